  // processing watchdog flush tests, run with +ctl_test=flush-NAME

  localparam int FlushWatchdogLimit = 10000;
  localparam int FlushBoundCycles = 16;
  localparam int FlushCycles = 8;
  localparam int FlushStuckBeats = 100;
  localparam int FlushEstimateTail = 256;
  localparam int FlushTailLead = 400;
  localparam int FlushRiseLimit = 2000;
  localparam int FlushRecordLimit = 60000;
  localparam int FlushStartDelay = 2;

  // progress as the processing watchdog counts it, and its expiry
  int progress_last = -1;
  int watch_limit = 0;
  int watch_expiry = -1;

`ifndef TB_TOP_NO_TAPS
  // A pass position counts when it is issued, 2 cycles before it reaches sch_pass_valid.
  always @(posedge clk) begin
    if (!rst_n) begin
      progress_last = -1;
    end else begin
      if (u_dut.fft_fwd_valid === 1'b1 || u_dut.fft_inv_valid === 1'b1 ||
          u_dut.ilv_gather_valid === 1'b1 || (|u_dut.dec_done_valid) === 1'b1 ||
          (m_axis_bits_tvalid === 1'b1 && m_axis_bits_tready === 1'b1)) begin
        progress_last = cycle;
      end else if (u_dut.sch_pass_valid === 1'b1 && cycle - 2 > progress_last) begin
        progress_last = cycle - 2;
      end
      if (watch_limit > 0 && watch_expiry < 0 && progress_last >= 0 &&
          cycle - progress_last == watch_limit) begin
        watch_expiry = cycle;
        $display("%0d: the processing watchdog expires, %0d cycles after the last progress",
                 cycle, watch_limit);
      end
    end
  end
`endif

  // the job must be processed when the watch starts
  task automatic watch_start(input int limit);
    watch_limit  = limit;
    watch_expiry = -1;
  endtask

  function automatic int watch_expiry_cycle();
    return watch_expiry;
  endfunction

  // every run of sch_flush lasts 8 cycles
  int flush_rises = 0;
  int flush_rise_cycle = -1;
  int flush_fall_cycle = -1;
  int flush_run = 0;

`ifndef TB_TOP_NO_TAPS
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.sch_flush === 1'b1) begin
        if (flush_run == 0) begin
          flush_rises++;
          flush_rise_cycle = cycle;
          $display("%0d: sch_flush rises", cycle);
        end
        flush_run++;
      end else begin
        if (u_dut.sch_flush !== 1'b0) check(1'b0, $sformatf("sch_flush is %b", u_dut.sch_flush));
        if (flush_run > 0) begin
          flush_fall_cycle = cycle;
          if (flush_run != FlushCycles) begin
            check(1'b0, $sformatf("sch_flush was high for %0d cycles from cycle %0d, expected %0d",
                                  flush_run, flush_rise_cycle, FlushCycles));
          end
        end
        flush_run = 0;
      end
    end else begin
      flush_run = 0;
    end
  end
`endif

  // jobs aborted while they decode in the main flow: no packet header valid later than 8 cycles
  // after the ABORT write was answered
  int abort_checked = 0;

  always @(negedge clk) begin
    int late;
    if (ctl_test == "") begin
      if (records_got < abort_checked) abort_checked = 0;
      while (abort_checked < records_got && abort_checked < MaxJobs) begin
        if (job_inject[abort_checked] == "abort" && abort_answer[abort_checked] >= 0) begin
          late = ctl_started_after(abort_checked, abort_answer[abort_checked]);
          check(late == 0, $sformatf(
                "job tag %02x aborted while it decodes: %0d packets started more than %0d cycles after the ABORT write was answered at cycle %0d",
                job_tag[abort_checked], late, CtlPacketSlack, abort_answer[abort_checked]));
        end
        abort_checked++;
      end
    end
  end

  // the stuck point: a handshake net of pfd_top held low by the testbench
  string flush_point = "";
  bit flush_forced = 1'b0;
  int flush_point_beats = 0;
  int flush_point_last = -1;
  int flush_start_offered[Ports];

  // first gather start and last gather end of the processed jobs
  int flush_gather_start = -1;
  int flush_gather_end = -1;

`ifndef TB_TOP_NO_TAPS
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.sch_gather_start === 1'b1 && flush_gather_start < 0) flush_gather_start = cycle;
      if (u_dut.ilv_gather_valid === 1'b1 && u_dut.ilv_gather_last === 1'b1) flush_gather_end = cycle;
    end
  end
`endif

`ifndef TB_TOP_NO_TAPS
  always @(posedge clk) begin
    if (rst_n && !flush_forced) begin
      case (flush_point)
        "forward": begin
          if (u_dut.fft_fwd_valid === 1'b1 && u_dut.fft_fwd_last === 1'b1) begin
            flush_point_beats++;
            flush_point_last = cycle;
          end
        end
        "inverse": begin
          if (u_dut.fft_inv_valid === 1'b1 && u_dut.fft_inv_last === 1'b1) begin
            flush_point_beats++;
            flush_point_last = cycle;
          end
        end
        "gather": begin
          if (u_dut.ilv_gather_valid === 1'b1 && u_dut.ilv_gather_last === 1'b1) begin
            flush_point_beats++;
            flush_point_last = cycle;
          end
        end
        "decoder": begin
          if (u_dut.ilv_dec_valid[0] === 1'b1 && u_dut.ilv_dec_ready[0] === 1'b1) begin
            flush_point_beats++;
            flush_point_last = cycle;
          end
        end
        default: ;
      endcase
    end
  end
`endif

  // Holds the net low from the cycle after the last beat of the first transform or gather, or after
  // the 100th step handshake of lane 0, so that no transform stops halfway and no handshake is cut.
  task automatic flush_stick();
    int needed = flush_point == "decoder" ? FlushStuckBeats : 1;
    int waited = 0;
    while (!(flush_point_beats >= needed && flush_point_last == cycle - 1) &&
           waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < CtlWaitLimit, $sformatf("%0d events at the %s point, %0d needed before the force",
                                           flush_point_beats, flush_point, needed));
`ifdef TB_TOP_NO_TAPS
    $fatal(1, "the flush tests hold nets inside pfd_top, so they need the unit hierarchy");
`else
    case (flush_point)
      "forward": begin
        force u_dut.fft_fwd_valid = 1'b0;
        force u_dut.fft_fwd_last = 1'b0;
      end
      "inverse": begin
        force u_dut.fft_inv_valid = 1'b0;
        force u_dut.fft_inv_last = 1'b0;
      end
      "gather": begin
        force u_dut.ilv_gather_valid = 1'b0;
        force u_dut.ilv_gather_last = 1'b0;
      end
      "decoder": force u_dut.ilv_dec_valid[0] = 1'b0;
      default: $fatal(1, "no stuck point %s", flush_point);
    endcase
    u_dut.u_sch_bound_props.engine_forced = 1'b1;
`endif
    flush_forced = 1'b1;
    $display("%0d: the job is stuck at the %s point after %0d %s", cycle, flush_point,
             flush_point_beats, flush_point == "decoder" ? "steps" : "transforms or gathers");
  endtask

  task automatic flush_unstick();
`ifndef TB_TOP_NO_TAPS
    case (flush_point)
      "forward": begin
        release u_dut.fft_fwd_valid;
        release u_dut.fft_fwd_last;
      end
      "inverse": begin
        release u_dut.fft_inv_valid;
        release u_dut.fft_inv_last;
      end
      "gather": begin
        release u_dut.ilv_gather_valid;
        release u_dut.ilv_gather_last;
      end
      "decoder": release u_dut.ilv_dec_valid[0];
      default: ;
    endcase
    u_dut.u_sch_bound_props.engine_forced = 1'b0;
`endif
    $display("%0d: the %s point is released", cycle, flush_point);
  endtask

  // true when the cycle lies within the first run of sch_flush
  function automatic bit flush_during(input int at);
    return flush_rise_cycle >= 0 && at >= flush_rise_cycle && at < flush_rise_cycle + FlushCycles;
  endfunction

  // The PUSH of the job and a read of PUSH_COUNT offered in the same cycle. The write takes effect
  // first, so the read returns the count with the push. The job's blocks start a few cycles after
  // the push is answered, so that their start beats find the job pushed.
  task automatic flush_push_read(input int job, output int push_answer, output int read_answer);
    bit write_done = 1'b0;
    bit read_done = 1'b0;
    bit sent = 1'b0;
    bit address_now;
    bit data_now;
    bit read_now;
    int waited = 0;
    logic [1:0] write_response = 2'bxx;
    logic [1:0] read_response = 2'bxx;
    logic [31:0] read_data = 32'hx;
    if (!(register_kind[ctl_line] == LineWrite && register_address[ctl_line] == AddrPush)) begin
      $fatal(1, "regs.txt line %0d: a PUSH write expected", ctl_line + 1);
    end
    push_answer = -1;
    read_answer = -1;
    axil_acquire();
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = AddrPush;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = register_data[ctl_line];
    s_axi_wstrb   = 4'hf;
    s_axi_bready  = 1'b1;
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = AddrPushCount;
    s_axi_rready  = 1'b1;
    while (!(write_done && read_done) && waited < 100) begin
      #(SampleDelay);
      if (s_axi_bvalid && s_axi_bready && !write_done) begin
        write_done = 1'b1;
        write_response = s_axi_bresp;
        push_answer = cycle;
      end
      if (s_axi_rvalid && s_axi_rready && !read_done) begin
        read_done = 1'b1;
        read_response = s_axi_rresp;
        read_data = s_axi_rdata;
        read_answer = cycle;
      end
      address_now = s_axi_awvalid && s_axi_awready;
      data_now = s_axi_wvalid && s_axi_wready;
      read_now = s_axi_arvalid && s_axi_arready;
      @(negedge clk);
      waited++;
      if (address_now) s_axi_awvalid = 1'b0;
      if (data_now) s_axi_wvalid = 1'b0;
      if (read_now) s_axi_arvalid = 1'b0;
      if (write_done) s_axi_bready = 1'b0;
      if (read_done) s_axi_rready = 1'b0;
      if (write_done && !sent && cycle > push_answer + FlushStartDelay - 1) begin
        for (int port = 0; port < Ports; port++) flush_start_offered[port] = -1;
        ctl_send_blocks(job, 1'b1, 1'b1);
        sent = 1'b1;
      end
    end
    if (!sent) ctl_send_blocks(job, 1'b1, 1'b1);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    axil_busy = 1'b0;
    last_activity = cycle;
    ctl_line++;
    pushes++;
    ctl_jobs_pushed++;
    check(write_done && write_response === RespOkay, $sformatf(
          "PUSH during the flush: response %0d", write_response));
    check(read_done && read_response === RespOkay && read_data === 32'(pushes), $sformatf(
          "PUSH_COUNT read with the PUSH during the flush gives %h (response %0d), expected %0d",
          read_data, read_response, pushes));
    $display("%0d: job %0d pushed during the flush, answered at cycle %0d, PUSH_COUNT read at cycle %0d",
             cycle, pushes, push_answer, read_answer);
  endtask

  always @(posedge clk) begin
    if (rst_n && flush_point != "") begin
      for (int port = 0; port < Ports; port++) begin
        if (in_valid[port] === 1'b1 && in_user[port][0] === 1'b1 && flush_start_offered[port] < 0 &&
            flush_forced) begin
          flush_start_offered[port] = cycle;
        end
      end
    end
  end

  // A job stuck at one point of its processing, flushed on the expiry of the processing watchdog,
  // and an 8-user job with caps of 8 received into the other slot meanwhile. With "abort", two
  // ABORT writes during the flush, and with "push", a push, reads and start beats during it. With
  // "stuck-abort", the job held at decoder lane 0 is aborted before the expiry. It cannot reach
  // the end of its iteration, so it is flushed and retires ABORTED.
  task automatic ctl_flush_test(input string point);
    int stuck = 0;
    int eight = 1;
    int short_job = 2;
    bit aborting = point == "abort";
    bit pushing = point == "push";
    bit stuck_abort = point == "stuck-abort";
    int failure;
    int expiry;
    int retire;
    int flight_end;
    int waited;
    int push_answer;
    int read_answer;
    int answer;
    int saved_gaps;
    logic [31:0] data;
    logic [1:0] response;
    if (job_count != 3) $fatal(1, "the flush tests need a case of three jobs");
    if (aborting) begin
      eight = 2;
      short_job = 1;
    end
    if (job_users[eight] != 8'hff) $fatal(1, "job %0d of the flush case must have 8 users", eight);
    flush_point = aborting ? "gather" : pushing ? "forward" : stuck_abort ? "decoder" : point;
    for (int port = 0; port < Ports; port++) flush_start_offered[port] = -1;
    $display("flush test %s: job tag %02x stuck at the %s point, WATCHDOG %0d, bound %0d cycles",
             point, job_tag[stuck], flush_point, FlushWatchdogLimit, FlushBoundCycles);

    ctl_expect_processed_failure(stuck, stuck_abort ? PFD_ST_ABORTED : PFD_ST_WATCHDOG, 1'b0);
    if (aborting) ctl_expect_unprocessed(short_job, PFD_ST_ABORTED, 1'b0);

    ctl_start(CtlRecordIrqs);
    write_expect(AddrWatchdog, 32'(FlushWatchdogLimit), 4'hf, RespOkay);

    // the stuck job's estimates, then the next job's, which stop short of their end unless the
    // next job is the one aborted
    ctl_play_job();
    ctl_play_job();
    if (pushing) ctl_play_job(1'b1);
    else if (!aborting) ctl_play_job();
    ctl_send_blocks(stuck, 1'b0, 1'b1);
    ctl_send_blocks(1, 1'b0, 1'b1);
    waited = 0;
    while (job_est_beats[1] < (aborting ? EstBeats : EstBeats - FlushEstimateTail) &&
           waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!aborting) port_go[EstPort] = 1'b0;
    $display("%0d: %0d estimate beats of job tag %02x are in", cycle, job_est_beats[1], job_tag[1]);

    // the antenna blocks start the stuck job
    ctl_send_blocks(stuck, 1'b1, 1'b0);
    ctl_send_blocks(1, 1'b1, 1'b0);
    if (!aborting && !pushing) ctl_send_blocks(short_job, 1'b1, 1'b0);
    flush_stick();
    watch_start(FlushWatchdogLimit);

    // abort while the decoder is held
    failure = -1;
    if (stuck_abort) begin
      repeat (FlushStartDelay) @(negedge clk);
      ctl_abort(9'(job_tag[stuck]));
      failure = ctl_abort_cycle;
      check(watch_expiry < 0, $sformatf(
            "job tag %02x: ABORT answered at cycle %0d, after the expiry at cycle %0d",
            job_tag[stuck], failure, watch_expiry));
    end

    // the rest of the estimates, to end shortly before the expiry
    if (!aborting) begin
      while (cycle < progress_last + FlushWatchdogLimit - FlushTailLead && watch_expiry < 0) begin
        @(negedge clk);
      end
      port_go[EstPort] = 1'b1;
      if (!pushing) ctl_send_blocks(short_job, 1'b0, 1'b1);
      $display("%0d: the rest of the estimates of job tag %02x is sent", cycle, job_tag[1]);
    end

    while (watch_expiry < 0) @(negedge clk);
    expiry = watch_expiry;
    waited = 0;
    while (flush_rises == 0 && waited < FlushRiseLimit) begin
      @(negedge clk);
      waited++;
    end
    check(flush_rises > 0, $sformatf(
          "job tag %02x: sch_flush did not rise within %0d cycles of the expiry at cycle %0d",
          job_tag[stuck], FlushRiseLimit, expiry));

    if (flush_rises > 0) begin
      fork
        begin
          while (flush_run < 2) @(negedge clk);
          flush_unstick();
        end
      join_none
`ifndef TB_TOP_NO_TAPS
      u_taps.drop_job();
`endif
      if (aborting) begin
        ctl_abort(9'(job_tag[stuck]));
        answer = ctl_abort_cycle;
        check(flush_during(answer), $sformatf(
              "ABORT of the flushed job answered at cycle %0d, outside the flush from cycle %0d",
              answer, flush_rise_cycle));
        ctl_abort(9'h100);
        check(flush_during(ctl_abort_cycle), $sformatf(
              "ABORT of every job answered at cycle %0d, outside the flush from cycle %0d",
              ctl_abort_cycle, flush_rise_cycle));
      end
      if (pushing) begin
        saved_gaps = gap_percent;
        gap_percent = 0;
        flush_push_read(short_job, push_answer, read_answer);
        check(flush_during(push_answer) && flush_during(read_answer), $sformatf(
              "PUSH answered at cycle %0d and PUSH_COUNT read at cycle %0d, outside the flush from cycle %0d",
              push_answer, read_answer, flush_rise_cycle));
        read_expect(AddrId, IdValue, 32'hffff_ffff, "ID read during the flush");
        for (int port = 0; port < Ports; port++) begin
          check(flush_during(flush_start_offered[port]), $sformatf(
                "start beat on input %0d offered at cycle %0d, outside the flush from cycle %0d",
                port, flush_start_offered[port], flush_rise_cycle));
        end
        gap_percent = saved_gaps;
      end
    end else begin
      report_state();
`ifndef TB_TOP_NO_TAPS
      u_taps.report_progress();
`endif
      flush_unstick();
    end

    // the flushed job: one WATCHDOG record in push order, on time, after its packets
    waited = 0;
    while (records_got <= stuck && waited < FlushRecordLimit) begin
      @(negedge clk);
      waited++;
    end
    if (records_got <= stuck) begin
      check(1'b0, $sformatf(
            "job tag %02x: no status record within %0d cycles of the processing watchdog expiry at cycle %0d",
            job_tag[stuck], FlushRecordLimit, expiry));
      report_state();
`ifndef TB_TOP_NO_TAPS
      u_taps.report_progress();
`endif
      $display("TEST FAILED tb_top %s %s: the flushed job never retired, %0d errors of %0d checks",
               ctl_test, case_name, errors, checks);
      $fatal(1, "tb_top %s failed", ctl_test);
    end
    ctl_check_stopped(stuck, stuck_abort ? failure : expiry, 1'b0, -1,
                      stuck_abort ? "aborted while stuck, then flushed" : "flushed");
`ifndef TB_TOP_NO_TAPS
    retire = job_retire_cycle[stuck];
`else
    retire = status_first_valid[stuck];
`endif
    flight_end = expiry;
    if (job_last_bits[stuck] > flight_end) flight_end = job_last_bits[stuck];
    $display("MEASURE job tag %02x flushed: expiry at cycle %0d, sch_flush from cycle %0d, retirement +%0d, record +%0d",
             job_tag[stuck], expiry, flush_rise_cycle, retire - expiry,
             status_first_valid[stuck] - expiry);
    check(retire >= expiry && retire - flight_end <= FlushBoundCycles, $sformatf(
          "job tag %02x: retired %0d cycles after the expiry and %0d after its last packet word, bound %0d",
          job_tag[stuck], retire - expiry, retire - flight_end, FlushBoundCycles));
    check(flush_rise_cycle > expiry && flush_rise_cycle > job_last_bits[stuck] &&
          flush_rise_cycle < retire, $sformatf(
          "sch_flush rose at cycle %0d, expected after the expiry at %0d and the last packet word at %0d and before the retirement at %0d",
          flush_rise_cycle, expiry, job_last_bits[stuck], retire));

    // the jobs behind it; the aborted one retires right after the flushed one
    if (aborting) begin
      ctl_wait_record(short_job);
      ctl_record_irq(1'b1, "after the flushed job's record and that of the job aborted during the flush");
      ctl_play_job();
      ctl_send_blocks(eight, 1'b1, 1'b1);
    end else begin
      ctl_record_irq(1'b1, "after the flushed job's record");
    end
    ctl_clean_record(eight);
    $display("MEASURE job tag %02x after the flush: status record +%0d after the last input beat",
             job_tag[eight], status_first_valid[eight] - job_last_beat[eight]);
    check(job_last_beat[eight] >= 0 &&
          status_first_valid[eight] - job_last_beat[eight] <= CtlEightIterations, $sformatf(
          "job tag %02x: status record %0d cycles after the last input beat, target %0d",
          job_tag[eight], status_first_valid[eight] - job_last_beat[eight], CtlEightIterations));
    if (!aborting) ctl_clean_record(short_job);
    check(flush_rises == 1, $sformatf("%0d runs of sch_flush, one expected", flush_rises));

    ctl_records_end();
  endtask

  // An ABORT of the first job answered during its first soft-symbol gather, then two clean jobs.
  // The job stops at the end of its iteration and retires ABORTED within the abort bound.
  task automatic ctl_gather_abort_test();
    int aborted = 0;
    int waited = 0;
    if (job_count != 3) $fatal(1, "the gather abort test needs a case of three jobs");
    ctl_expect_processed_failure(aborted, PFD_ST_ABORTED, 1'b0);
    ctl_start(CtlRecordIrqs);

    ctl_play_job();
    ctl_play_job();
    ctl_play_job();
    for (int job = 0; job < job_count; job++) ctl_send_blocks(job, 1'b1, 1'b1);

    while (flush_gather_start < 0 && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(flush_gather_start >= 0, $sformatf("job tag %02x: no gather started", job_tag[aborted]));
    repeat (FlushStartDelay) @(negedge clk);
    ctl_abort(9'(job_tag[aborted]));
    check(flush_gather_end < flush_gather_start, $sformatf(
          "job tag %02x: the gather from cycle %0d ended at cycle %0d, before the ABORT was answered at cycle %0d",
          job_tag[aborted], flush_gather_start, flush_gather_end, ctl_abort_cycle));

    ctl_wait_record(aborted);
    ctl_check_stopped(aborted, ctl_abort_cycle, 1'b1, -1, "aborted in a gather");
    ctl_record_irq(1'b1, "after the record of the job aborted in a gather");
    ctl_clean_record(1);
    ctl_clean_record(2);
    check(flush_rises == 0, $sformatf("%0d runs of sch_flush, none expected", flush_rises));

    ctl_records_end();
  endtask
