  // faults that meet a build, a rebuild wait or a flush, run with +ctl_test=NAME

`ifndef TB_TOP_NO_TAPS
  localparam int FaultGatherLimit = 64;
  localparam int FaultFlushHold = 2000;
  localparam int FaultFlushPass = 2;
  localparam int FaultBuilderBank = 12;
  localparam int FaultWaitBank = 9;
  localparam int FaultChainLimit = 1200 + 3 * 4356;

  // sch_dec_drop pulses, the first gather start and the positions solved in one pass
  int fault_drops = 0;
  int fault_drop_cycle = -1;
  bit fault_gather_watch = 1'b0;
  int fault_gather_cycle = -1;
  int fault_pass_watch = 0;
  int fault_passes = 0;
  bit fault_solved[PFD_N];
  int fault_solved_cycle[PFD_N];
  int fault_solved_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.sch_dec_drop === 1'b1) begin
        fault_drops++;
        if (fault_drop_cycle < 0) fault_drop_cycle = cycle;
      end
      if (fault_gather_watch && fault_gather_cycle < 0 && u_dut.sch_gather_start === 1'b1) begin
        fault_gather_cycle = cycle;
      end
      if (fault_pass_watch > 0) begin
        if (u_dut.sch_pass_valid === 1'b1 && u_dut.sch_pass_first === 1'b1) fault_passes++;
        if (u_dut.slv_out_valid === 1'b1 && fault_passes == fault_pass_watch) begin
          if (!fault_solved[u_dut.slv_out_pos]) fault_solved_count++;
          fault_solved[u_dut.slv_out_pos] = 1'b1;
          fault_solved_cycle[u_dut.slv_out_pos] = cycle;
        end
      end
    end
  end

  function automatic int fault_retire(input int job);
    return job_retire_cycle[job];
  endfunction

  function automatic int fault_bank_of(input string path);
    for (int bank = 0; bank < 16; bank++) begin
      if (pfd_ram_flip_pkg::contains(path, $sformatf("g_bank[%0d].", bank))) return bank;
    end
    return -1;
  endfunction

  // the held gather is let go in the second cycle of sch_flush
  task automatic fault_release_gather();
    fork
      begin
        while (flush_run < 2) @(negedge clk);
        release u_dut.ilv_gather_valid;
        release u_dut.ilv_gather_last;
        $display("%0d: the gather point is released", cycle);
      end
    join_none
  endtask

  task automatic fault_wait_drop(input int job, input string what);
    int waited = 0;
    while (fault_drop_cycle < 0 && records_got <= job && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(fault_drop_cycle >= 0, $sformatf("job tag %02x %s: no sch_dec_drop pulse", job_tag[job],
                                           what));
  endtask

  task automatic fault_end_without_taps();
    string name;
    ctl_records_end();
    check(packet_now.size() == 0, $sformatf("%0d words of an unfinished packet", packet_now.size()));
    $display("tap errors, not counted: %0d", u_taps.errors);
    name = {ctl_test, " ", case_name};
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_top %s: %0d checks, %0d records", name, checks, records_got);
      $finish;
    end else begin
      $display("TEST FAILED tb_top %s: %0d errors of %0d checks", name, errors, checks);
      $fatal(1, "tb_top %s failed", name);
    end
    #10;
  endtask

  // A damaged lane read of bank 12 starts its rebuild, and a second flip hits a read of the
  // builder while a job on banks 0 and 1 is processed. That job must match the model, the failed
  // rebuild must clear the bank's valid flag, and a job that names the bank is then INVALID.
  task automatic ctl_builder_parity_test();
    int damaged = 0;
    int running = 1;
    int refused = 2;
    int clean = 3;
    int bank = FaultBuilderBank;
    int first_header;
    int flip;
    logic [31:0] valid;
    logic [31:0] data;
    logic [31:0] after;
    logic [1:0] response;
    string what = "builder read";
    if (job_count != 4) $fatal(1, "the builder parity test needs a case of four jobs");

    ctl_start(7'h00);
    ctl_play_job();
    ctl_play_job();
    axil_read(AddrPermValid, valid, response);
    check(valid[bank] && valid[0] && valid[1], $sformatf(
          "PERM_VALID %h before the first job, banks 0, 1 and %0d expected valid", valid, bank));

    // the lane's damaged read starts the rebuild
    ctl_expect_parity(damaged);
    first_header = ctl_header_tag.size();
    ctl_rebuild_arm(damaged, bank, 41, 1'b1);
    ctl_send_ahead(damaged, running);
    ctl_wait_flip(damaged);
    ctl_rebuild_seen(bank, what);
    ctl_wait_record(damaged);
    ctl_rebuild_flip_check(damaged, bank, 1'b1, first_header);

    // only the builder reads the bank now
    ctl_wait_processing(running);
    ctl_status(data);
    check(data[CtlStatusRebuild] === 1'b1 && int'(data[CtlStatusBank+:4]) == bank, $sformatf(
          "%s: STATUS %h when job tag %02x is processed, the rebuild of bank %0d expected", what,
          data, job_tag[running], bank));
    ctl_flip_cycle = -1;
    pfd_ram_flip_pkg::arm($sformatf("u_ilv.u_perm.g_bank[%0d].", bank), 0, 1'b0);
    ctl_wait_flip(running);
    flip = ctl_parity_failure();
    if (pfd_ram_flip_pkg::done) ctl_show_flip();
    pfd_ram_flip_pkg::disarm();
    check(pfd_ram_flip_pkg::done && fault_bank_of(pfd_ram_flip_pkg::flipped_path) == bank, $sformatf(
          "%s: the flip hit %s, bank %0d expected", what, pfd_ram_flip_pkg::flipped_path, bank));
    check(u_taps.current_tag == job_tag[running] && records_got <= running, $sformatf(
          "%s: job tag %02x is not processed at the damaged read of cycle %0d", what,
          job_tag[running], flip));
    ctl_rebuild_wait_end(bank, -1, what, after);

    // no job fails, the bank is no longer valid
    ctl_clean_record(running);
    read_expect(AddrPermValid, valid & ~(32'd1 << bank), 32'h0000_ffff,
                {what, ": PERM_VALID after the failed rebuild"});
    write_expect(AddrIrqStatus, 32'h0000_007f, 4'hf, RespOkay);
    ctl_expect_invalid(refused);
    ctl_play_job();
    ctl_wait_record(refused);
    ctl_play_job();
    ctl_send_blocks(clean, 1'b1, 1'b1);
    ctl_clean_record(clean);
    fault_end_without_taps();
  endtask

  // A job whose lane waits for a rebuild is aborted. It must finish its first iteration once the
  // rebuild ends, send no packet and retire within the abort bound plus the wait.
  task automatic ctl_abort_rebuild_test();
    int damaged = 0;
    int waiting = 1;
    int clean = 2;
    int bank = FaultWaitBank;
    int first_header;
    int waited;
    int answer;
    int retire;
    int rebuild_wait;
    logic [31:0] data;
    logic [31:0] after;
    string what = "abort during a rebuild wait";
    if (job_count != 3) $fatal(1, "the abort rebuild test needs a case of three jobs");

    ctl_start(CtlRecordIrqs);
    ctl_play_job();
    ctl_play_job();
    ctl_expect_parity(damaged);
    ctl_expect_processed_failure(waiting, PFD_ST_ABORTED, 1'b0);
    first_header = ctl_header_tag.size();
    ctl_watch_tag = job_tag[waiting];
    ctl_watch_metrics = -1;
    ctl_watch_step = -1;
    ctl_rebuild_arm(damaged, bank, 41, 1'b1);
    ctl_send_ahead(damaged, waiting);
    ctl_wait_flip(damaged);
    ctl_rebuild_seen(bank, what);

    // the waiting job has its metrics and no decoder step
    waited = 0;
    while (ctl_watch_metrics < 0 && records_got <= waiting && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    repeat (CtlDetectSlack) @(negedge clk);
    ctl_status(data);
    check(data[CtlStatusRebuild] === 1'b1 && ctl_watch_metrics >= 0 && ctl_watch_step < 0,
          $sformatf("%s: STATUS %h, job tag %02x last metric beat at cycle %0d, first step at %0d, the lane must wait for the rebuild",
                    what, data, job_tag[waiting], ctl_watch_metrics, ctl_watch_step));
    ctl_abort(9'(job_tag[waiting]));
    answer = ctl_abort_cycle;
    ctl_rebuild_wait_end(bank, -1, what, after);

    ctl_wait_record(damaged);
    ctl_rebuild_flip_check(damaged, bank, 1'b1, first_header);
    ctl_wait_record(waiting);
    ctl_check_stopped(waiting, answer, 1'b0, -1, "aborted while its lane waits");

    // The rebuild end lies between the last read that showed it and the first that did not, so
    // the wait is taken up to the later one.
    retire = fault_retire(waiting);
    rebuild_wait = ctl_rebuild_cleared - answer;
    $display("MEASURE %s: job tag %02x retired +%0d after the ABORT answer, rebuild cleared +%0d, first decoder step at cycle %0d",
             what, job_tag[waiting], retire - answer, rebuild_wait, ctl_watch_step);
    check(retire > answer && retire - answer <= CtlAbortBound + rebuild_wait, $sformatf(
          "%s: job tag %02x retired %0d cycles after the ABORT answer, bound %0d plus a wait of %0d",
          what, job_tag[waiting], retire - answer, CtlAbortBound, rebuild_wait));
    check(ctl_watch_step > ctl_rebuild_last - CtlReadSlack && retire > ctl_rebuild_last - CtlReadSlack, $sformatf(
          "%s: job tag %02x decoded from cycle %0d and retired at %0d, the rebuild was seen until %0d",
          what, job_tag[waiting], ctl_watch_step, retire, ctl_rebuild_last));
    ctl_watch_tag = -1;
    ctl_record_irq(1'b1, {"after ", what});

    ctl_play_job();
    ctl_send_blocks(clean, 1'b1, 1'b1);
    ctl_clean_record(clean);
    fault_end_without_taps();
  endtask

  // A bank read with a parity error during a flush: the gather of the stuck job goes on inside
  // pfd_ilv while its beats are held from pfd_top, and a short WATCHDOG makes the expiry come in
  // the middle of its walk. IRQ_STATUS bit 3 stays clear and the damaged direction is rebuilt.
  task automatic ctl_flush_parity_test();
    int stuck = 0;
    int clean = 1;
    int waited;
    int expiry;
    int failure;
    int retire;
    int bank;
    logic [31:0] valid;
    logic [31:0] after;
    logic [1:0] response;
    string what = "parity error during a flush";
    if (job_count != 2) $fatal(1, "the flush parity test needs a case of two jobs");

    ctl_expect_processed_failure(stuck, PFD_ST_WATCHDOG, 1'b0);
    ctl_start(7'h49);
    write_expect(AddrWatchdog, 32'(FlushWatchdogLimit), 4'hf, RespOkay);
    ctl_play_job();
    axil_read(AddrPermValid, valid, response);

    // the first gather is hidden from pfd_top from its start
    fault_gather_watch = 1'b1;
    ctl_send_blocks(stuck, 1'b1, 1'b1);
    waited = 0;
    while (fault_gather_cycle < 0 && records_got <= stuck && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(fault_gather_cycle >= 0, $sformatf("job tag %02x: no gather started", job_tag[stuck]));
    force u_dut.ilv_gather_valid = 1'b0;
    force u_dut.ilv_gather_last = 1'b0;
    $display("%0d: the gather started at cycle %0d is held", cycle, fault_gather_cycle);
    write_expect(AddrWatchdog, 32'(FaultGatherLimit), 4'hf, RespOkay);

    // the next bank read after the expiry returns a damaged word
    fault_wait_drop(stuck, what);
    expiry = fault_drop_cycle - 2;
    ctl_flip_cycle = -1;
    pfd_ram_flip_pkg::arm("u_ilv.u_perm.g_bank[", 0, 1'b0);
    fault_release_gather();
    waited = 0;
    while (flush_rises == 0 && waited < FlushRiseLimit) begin
      @(negedge clk);
      waited++;
    end
    if (flush_rises > 0) u_taps.drop_job();
    ctl_wait_record(stuck);
    pfd_ram_flip_pkg::disarm();
    failure = ctl_parity_failure();
    retire = fault_retire(stuck);
    bank = fault_bank_of(pfd_ram_flip_pkg::flipped_path);
    if (pfd_ram_flip_pkg::done) ctl_show_flip();
    $display("MEASURE %s: expiry at cycle %0d, parity error at %0d, sch_flush from %0d, retirement at %0d",
             what, expiry, failure, flush_rise_cycle, retire);
    check(pfd_ram_flip_pkg::done && bank >= 0 && failure > expiry && failure < retire, $sformatf(
          "%s: no damaged bank read between the expiry at cycle %0d and the retirement at %0d (read at %0d in %s)",
          what, expiry, retire, failure, pfd_ram_flip_pkg::flipped_path));
    ctl_check_stopped(stuck, expiry, 1'b0, -1, "flushed");
    check(retire - expiry <= FlushBoundCycles, $sformatf(
          "%s: job tag %02x retired %0d cycles after the expiry, bound %0d", what, job_tag[stuck],
          retire - expiry, FlushBoundCycles));

    // not reported, still rebuilt
    repeat (2) @(negedge clk);
    read_expect(AddrIrqStatus, 32'h41, 32'h0000_0049, {"IRQ_STATUS after ", what});
    check(irq === 1'b1, $sformatf("%s: irq low with IRQ_STATUS bits 0 and 6 set", what));
    write_expect(AddrIrqStatus, 32'h0000_007f, 4'hf, RespOkay);
    if (bank >= 0) begin
      ctl_rebuild_seen(bank, what);
      ctl_rebuild_wait_end(bank, -1, what, after);
    end
    read_expect(AddrPermValid, valid, 32'hffff_ffff, {what, ": PERM_VALID after the rebuild"});
    write_expect(AddrWatchdog, 32'(FlushWatchdogLimit), 4'hf, RespOkay);

    // the rebuilt bank serves the next job
    ctl_play_job();
    ctl_send_blocks(clean, 1'b1, 1'b1);
    ctl_clean_record(clean);
    repeat (2) @(negedge clk);
    read_expect(AddrIrqStatus, 32'h01, 32'h0000_0049, {"IRQ_STATUS after the job behind the ", what});
    write_expect(AddrIrqStatus, 32'h0000_007f, 4'hf, RespOkay);
    check(flush_rises == 1, $sformatf("%0d runs of sch_flush, one expected", flush_rises));
    ctl_records_end();
  endtask

  // WATCHDOG written twice during a flush that waits for a held packet: a small limit must not
  // expire again and zero must not stop the flush
  task automatic ctl_flush_write_test();
    int first = 0;
    int next = 1;
    int stalled_at;
    int answer;
    int retire;
    int flight_end;
    int waited;
    string what = "WATCHDOG written during the flush";
    if (job_count != 2) $fatal(1, "the flush write test needs a case of two jobs");

    ctl_expect_processed_failure(first, PFD_ST_WATCHDOG, 1'b1);
    ctl_start(CtlRecordIrqs);
    write_expect(AddrWatchdog, 32'(CtlProcessingLimit), 4'hf, RespOkay);
    ctl_play_job();
    force m_axis_bits_tready = 1'b0;
    ctl_send_blocks(first, 1'b1, 1'b1);
    waited = 0;
    while (ctl_headers_of(first) == 0 && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    stalled_at = cycle;
    watch_start(CtlProcessingLimit);
    fault_wait_drop(first, what);
    $display("%0d: expiry seen at cycle %0d, sch_dec_drop at %0d", cycle, watch_expiry_cycle(),
             fault_drop_cycle);

    // a limit far below the time the packet stays held, then zero
    write_expect(AddrWatchdog, 32'(FaultGatherLimit), 4'hf, RespOkay);
    answer = axil_write_answer;
    repeat (FaultFlushHold) @(negedge clk);
    check(answer > fault_drop_cycle && fault_retire(first) < 0 && records_got == first &&
          flush_rises == 0 && fault_drops == 1, $sformatf(
          "%s: WATCHDOG %0d answered at cycle %0d, then retirement at %0d, %0d records, %0d runs of sch_flush and %0d drops with the packet held",
          what, FaultGatherLimit, answer, fault_retire(first), records_got, flush_rises, fault_drops));
    write_expect(AddrWatchdog, 32'd0, 4'hf, RespOkay);
    repeat (FaultFlushHold) @(negedge clk);
    read_expect(AddrWatchdog, 32'd0, 32'hffff_ffff, {"WATCHDOG after ", what});
    check(fault_retire(first) < 0 && records_got == first, $sformatf(
          "%s: job tag %02x retired at cycle %0d with its packet held", what, job_tag[first],
          fault_retire(first)));
    read_expect(AddrStatus, 32'h0000_0101, 32'h0000_031f, {"STATUS with the packet held after ", what});

    // the flush goes on once the packet has left
    release m_axis_bits_tready;
    ctl_wait_record(first);
    ctl_check_stopped(first, watch_expiry_cycle(), 1'b0, -1, "flushed");
    retire = fault_retire(first);
    flight_end = job_last_bits[first] > fault_drop_cycle ? job_last_bits[first] : fault_drop_cycle;
    $display("MEASURE %s: last packet word at cycle %0d, sch_flush from %0d, retirement +%0d",
             what, job_last_bits[first], flush_rise_cycle, retire - flight_end);
    check(job_packets_got[first] == 1 && retire > flight_end &&
          retire - flight_end <= FlushBoundCycles, $sformatf(
          "%s: %0d packets, retirement %0d cycles after the last packet word, bound %0d", what,
          job_packets_got[first], retire - flight_end, FlushBoundCycles));
    check(flush_rises == 1 && flush_rise_cycle > job_last_bits[first] && flush_rise_cycle < retire &&
          fault_drops == 1, $sformatf(
          "%s: %0d runs of sch_flush, from cycle %0d, %0d drops, expected one run between the last packet word at %0d and the retirement at %0d",
          what, flush_rises, flush_rise_cycle, fault_drops, job_last_bits[first], retire));
    ctl_record_irq(1'b1, {"after ", what});

    ctl_play_job();
    ctl_send_blocks(next, 1'b1, 1'b1);
    ctl_clean_record(next);
    ctl_record_irq(1'b0, {"after the job behind ", what});
    ctl_records_end();
  endtask

  // A job flushed in the middle of its second pass: a WATCHDOG of one cycle, written while the
  // pass runs, expires at the first cycle without a pass position. The pivot field counts the
  // model's clamps of the positions solved up to the expiry, and CNT_CRC_FAIL adds nothing for it.
  task automatic ctl_flush_pivots_test();
    int stuck = 0;
    int clean = 1;
    int waited;
    int expiry;
    int partial = 0;
    int solved = 0;
    int clean_fails;
    logic [2:0] clamps[PFD_N];
    logic [31:0] word1;
    logic [31:0] word2 = 32'd0;
    logic [7:0] users = 8'(job_users[stuck]);
    string what = "flush in the middle of a pass";
    if (job_count != 2) $fatal(1, "the flush pivots test needs a case of two jobs");
    $readmemh($sformatf("%s/taps/job%02x/iter%0d/clamps.hex", vector_dir, job_tag[stuck] % 256,
                        FaultFlushPass), clamps);

    ctl_expect_processed_failure(stuck, PFD_ST_WATCHDOG, 1'b0);
    ctl_start(CtlRecordIrqs);
    write_expect(AddrWatchdog, 32'(FlushWatchdogLimit), 4'hf, RespOkay);
    ctl_play_job();
    check(u_taps.job_iteration_users[stuck][FaultFlushPass] == users, $sformatf(
          "job tag %02x: users %02x in iteration %0d of the model, all of %02x expected",
          job_tag[stuck], u_taps.job_iteration_users[stuck][FaultFlushPass], FaultFlushPass, users));

    // the limit drops to one cycle halfway through the pass
    fault_pass_watch = FaultFlushPass;
    ctl_send_blocks(stuck, 1'b1, 1'b1);
    waited = 0;
    while (fault_solved_count < PFD_N / 2 && records_got <= stuck && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    write_expect(AddrWatchdog, 32'd1, 4'hf, RespOkay);
    fault_wait_drop(stuck, what);
    expiry = fault_drop_cycle - 2;

    // the expected record, from the positions solved up to the expiry
    for (int position = 0; position < PFD_N; position++) begin
      if (fault_solved[position] && fault_solved_cycle[position] <= expiry) begin
        partial += int'(clamps[position]);
        solved++;
      end
    end
    for (int user = 0; user < 8; user++) begin
      if (users[user]) word2[4*user+:4] = 4'd1;
    end
    word1 = 32'(partial) << 16 | 32'(users);
    status_expected[PFD_STATUS_BEATS*stuck+1] = word1;
    status_expected[PFD_STATUS_BEATS*stuck+2] = word2;
    status_mask[PFD_STATUS_BEATS*stuck+1] = 32'hffff_ffff;
    status_mask[PFD_STATUS_BEATS*stuck+2] = 32'hffff_ffff;
    $display("MEASURE %s: %0d positions of pass %0d solved up to the expiry at cycle %0d (WATCHDOG answered at %0d), %0d clamps in the model",
             what, solved, FaultFlushPass, expiry, axil_write_answer, partial);
    check(solved >= PFD_N / 2 && solved < PFD_N && expiry >= axil_write_answer, $sformatf(
          "%s: %0d positions solved up to the expiry at cycle %0d, a pass cut short expected",
          what, solved, expiry));
    waited = 0;
    while (flush_rises == 0 && waited < FlushRiseLimit) begin
      @(negedge clk);
      waited++;
    end
    if (flush_rises > 0) u_taps.drop_job();
    ctl_wait_record(stuck);
    ctl_check_stopped(stuck, expiry, 1'b0, -1, "flushed");
    read_expect(AddrCntCrcFail, 32'd0, 32'hffff_ffff, {"CNT_CRC_FAIL after ", what});
    read_expect(AddrCntPivot, 32'(partial), 32'hffff_ffff, {"CNT_PIVOT after ", what});
    ctl_record_irq(1'b1, {"after ", what});
    write_expect(AddrWatchdog, 32'(FlushWatchdogLimit), 4'hf, RespOkay);

    // the next job adds its own
    ctl_play_job();
    ctl_send_blocks(clean, 1'b1, 1'b1);
    ctl_clean_record(clean);
    clean_fails = 0;
    for (int user = 0; user < 8; user++) begin
      if (job_users[clean][user] && !status_expected[PFD_STATUS_BEATS*clean+1][8+user]) clean_fails++;
    end
    read_expect(AddrCntCrcFail, 32'(clean_fails), 32'hffff_ffff,
                {"CNT_CRC_FAIL after the job behind the ", what});
    read_expect(AddrCntPivot, 32'(partial) + (status_expected[PFD_STATUS_BEATS*clean+1] >> 16),
                32'hffff_ffff, {"CNT_PIVOT after the job behind the ", what});
    check(flush_rises == 1, $sformatf("%0d runs of sch_flush, one expected", flush_rises));
    ctl_records_end();
  endtask

  // the longest time without progress while the watched job is processed
  int fault_pause_tag = -1;
  int fault_pause_longest = 0;

  always @(negedge clk) begin
    if (rst_n && fault_pause_tag >= 0 && u_taps.current_tag == fault_pause_tag && progress_last >= 0 &&
        cycle - progress_last > fault_pause_longest) begin
      fault_pause_longest = cycle - progress_last;
    end
  end

  // Words of the inverse directions of banks 3, 5 and 9 are damaged before a job that reads all
  // three, so their rebuilds run one after the other, lowest bank first. The job behind it names
  // bank 9 and waits for all three with WATCHDOG at 1,200 cycles plus three build times, which
  // must not expire.
  task automatic ctl_chained_rebuilds_test();
    int damaged = 0;
    int waiting = 1;
    int clean = 2;
    int banks[$];
    int start;
    logic [31:0] data;
    string what = "three rebuilds in a row";
    if (job_count != 3) $fatal(1, "the chained rebuilds test needs a case of three jobs");

    ctl_start(7'h00);
    write_expect(AddrWatchdog, 32'(FaultChainLimit), 4'hf, RespOkay);
    ctl_play_job();
    ctl_play_job();
    ctl_expect_parity(damaged);
    u_dut.u_ilv.u_perm.g_bank[3].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
        ~u_dut.u_ilv.u_perm.g_bank[3].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
    u_dut.u_ilv.u_perm.g_bank[5].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
        ~u_dut.u_ilv.u_perm.g_bank[5].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
    u_dut.u_ilv.u_perm.g_bank[9].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
        ~u_dut.u_ilv.u_perm.g_bank[9].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
    $display("%0d: bit 0 of word 133 flipped in banks 3, 5 and 9", cycle);
    fault_pause_tag = job_tag[waiting];
    ctl_send_ahead(damaged, waiting);
    ctl_wait_record(damaged);
    check(ctl_late_packets(damaged, 0, -1) == 0, $sformatf(
          "PARITY job tag %02x: a packet, its first users found their banks damaged", job_tag[damaged]));

    // the rebuilds in STATUS, in bank order
    start = cycle;
    do begin
      ctl_status(data);
      if (data[CtlStatusRebuild] === 1'b1 &&
          (banks.size() == 0 || banks[banks.size()-1] != int'(data[CtlStatusBank+:4]))) begin
        banks.push_back(int'(data[CtlStatusBank+:4]));
        $display("%0d: %s: STATUS %h shows the rebuild of bank %0d", cycle, what, data,
                 data[CtlStatusBank+:4]);
      end
    end while (!(banks.size() > 0 && banks[banks.size()-1] == 9 && data[CtlStatusRebuild] === 1'b0) &&
               cycle - start < 4 * CtlBitBuild);
    check(banks.size() == 3 && banks[0] == 3 && banks[1] == 5 && banks[2] == 9, $sformatf(
          "%s: rebuilds of banks %p seen, 3, 5 and 9 in this order expected", what, banks));

    // the job behind waits for all of them and is not flushed
    ctl_clean_record(waiting);
    fault_pause_tag = -1;
    $display("MEASURE %s: job tag %02x went %0d cycles without progress, WATCHDOG %0d", what,
             job_tag[waiting], fault_pause_longest, FaultChainLimit);
    check(fault_pause_longest > CtlProcessingLimit && fault_pause_longest < FaultChainLimit, $sformatf(
          "%s: job tag %02x went %0d cycles without progress, more than %0d and less than %0d expected",
          what, job_tag[waiting], fault_pause_longest, CtlProcessingLimit, FaultChainLimit));
    check(flush_rises == 0 && fault_drops == 1, $sformatf(
          "%s: %0d runs of sch_flush and %0d drops, only the damaged job's drop expected", what,
          flush_rises, fault_drops));
    read_expect(AddrPermValid, 32'(1 << 3 | 1 << 5 | 1 << 9), 32'(1 << 3 | 1 << 5 | 1 << 9),
                {what, ": PERM_VALID after the rebuilds"});

    ctl_play_job();
    ctl_send_blocks(clean, 1'b1, 1'b1);
    ctl_clean_record(clean);
    fault_end_without_taps();
  endtask

  // WATCHDOG of 1 to 6 cycles written while a job's only packet leaves without backpressure, so
  // the expiry comes that many cycles after its last word, around the retirement. The job keeps
  // its own code with no flush only when the expiry is within 4 cycles of that retirement, and is
  // otherwise flushed with the fields of the decisions it made.
  task automatic ctl_expiry_retire_test();
    int sweep = job_count - 1;
    int limit;
    int word;
    int own;
    int code;
    int flushes;
    int waited;
    int expiry;
    int retire;
    string what = "expiry at the retirement";
    if (job_count < 2) $fatal(1, "the expiry sweep needs at least two jobs");

    ctl_start(7'h00);
    for (int job = 0; job < sweep; job++) begin
      limit = job + 1;
      word = PFD_STATUS_BEATS * job;
      own = int'(status_expected[word][11:8]);
      status_mask[word] = status_mask[word] & ~32'h0000_0f00;
      write_expect(AddrWatchdog, 32'd0, 4'hf, RespOkay);
      ctl_play_job();
      ctl_send_blocks(job, 1'b1, 1'b1);
      waited = 0;
      while (ctl_headers_of(job) == 0 && records_got <= job && waited < CtlWaitLimit) begin
        @(negedge clk);
        waited++;
      end
      force m_axis_bits_tready = 1'b1;
      write_expect(AddrWatchdog, 32'(limit), 4'hf, RespOkay);
      check(job_last_bits[job] < 0 && records_got == job, $sformatf(
            "%s: WATCHDOG %0d answered at cycle %0d, after the packet of job tag %02x had left",
            what, limit, axil_write_answer, job_tag[job]));
      flushes = flush_rises;
      ctl_wait_record(job);
      release m_axis_bits_tready;

      // the last packet word is the last progress
      code = int'(record_words[job][0][11:8]);
      expiry = job_last_bits[job] + limit;
      retire = fault_retire(job);
      $display("MEASURE %s: WATCHDOG %0d, job tag %02x status %0d, last packet word at cycle %0d, expiry at %0d, retirement %0d after it",
               what, limit, job_tag[job], code, job_last_bits[job], expiry, retire - expiry);
      if (code == own) begin
        check(flush_rises == flushes && retire - expiry <= 4, $sformatf(
              "%s: job tag %02x kept status %0d with %0d runs of sch_flush, retiring %0d cycles after the expiry",
              what, job_tag[job], code, flush_rises - flushes, retire - expiry));
      end else begin
        check(code == PFD_ST_WATCHDOG && flush_rises == flushes + 1 && retire >= expiry &&
              retire - expiry <= FlushBoundCycles, $sformatf(
              "%s: job tag %02x status %0d with %0d runs of sch_flush, retiring %0d cycles after the expiry, its own status %0d or WATCHDOG within %0d expected",
              what, job_tag[job], code, flush_rises - flushes, retire - expiry, own, FlushBoundCycles));
      end
    end

    write_expect(AddrWatchdog, 32'd0, 4'hf, RespOkay);
    ctl_play_job();
    ctl_send_blocks(sweep, 1'b1, 1'b1);
    ctl_clean_record(sweep);
    ctl_records_end();
  endtask

  // Commits of a bank with a damaged direction, and a load past the table length. The damaged
  // directions come from flipped words read by a lane or a gather, and rebuilds of lower banks
  // keep the builder busy, so the committed bank's own rebuild is still due at its PERM_COMMIT.
  localparam int DamageInverseBank = 9;
  localparam int DamageForwardBank = 10;
  localparam int DamageLoadBank = 11;
  localparam int DamageSideBank = 12;
  localparam int DamageShortRun = 16;
  localparam int DamageQuiet = 400;
  localparam int DamageFailCycles = 4;
  localparam int DamageRecordWait = 2000;

  // runs of the STATUS build field seen by the polls: commit pending in bit 5, rebuild in bit 4,
  // bank in bits 3:0
  int damage_state[$];
  int damage_first[$];
  int damage_last[$];
  int damage_invalid_reads = 0;

  function automatic int damage_code(input logic [31:0] status);
    return int'(status[CtlStatusBuild]) << 5 | int'(status[CtlStatusRebuild]) << 4 |
        int'(status[CtlStatusBank+:4]);
  endfunction

  function automatic string damage_name(input int state);
    case (state[5:4])
      2'b11: return $sformatf("commit pending, rebuild of bank %0d", state[3:0]);
      2'b10: return $sformatf("commit pending, build of bank %0d", state[3:0]);
      2'b01: return $sformatf("rebuild of bank %0d", state[3:0]);
      default: return state == 0 ? "idle" : $sformatf("idle with bank %0d", state[3:0]);
    endcase
  endfunction

  function automatic string damage_list(input int states[$]);
    string text = "";
    foreach (states[index]) text = {text, index > 0 ? " -> " : "", damage_name(states[index])};
    return text;
  endfunction

  task automatic damage_flip_inverse(input int bank);
    case (bank)
      2:
      u_dut.u_ilv.u_perm.g_bank[2].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[2].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      3:
      u_dut.u_ilv.u_perm.g_bank[3].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[3].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      4:
      u_dut.u_ilv.u_perm.g_bank[4].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[4].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      5:
      u_dut.u_ilv.u_perm.g_bank[5].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[5].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      6:
      u_dut.u_ilv.u_perm.g_bank[6].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[6].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      7:
      u_dut.u_ilv.u_perm.g_bank[7].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[7].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      9:
      u_dut.u_ilv.u_perm.g_bank[9].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[9].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      12:
      u_dut.u_ilv.u_perm.g_bank[12].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
          ~u_dut.u_ilv.u_perm.g_bank[12].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
      default: $fatal(1, "no flip of bank %0d", bank);
    endcase
    $display("%0d: bank %0d: bit 0 of word 133 flipped", cycle, bank);
  endtask

  task automatic damage_clear_runs();
    damage_state.delete();
    damage_first.delete();
    damage_last.delete();
    damage_invalid_reads = 0;
  endtask

  // STATUS and PERM_VALID polled until the state is seen, or with a negative state until STATUS
  // has shown no build or rebuild for DamageQuiet cycles
  task automatic damage_poll(input int bank, input int wanted, input int limit, input string what);
    logic [31:0] data;
    logic [31:0] valid;
    logic [1:0] response;
    int start = cycle;
    int quiet = -1;
    int state;
    bit found = 1'b0;
    while (!found && cycle - start < limit) begin
      ctl_status(data);
      state = damage_code(data);
      if (damage_state.size() == 0 || damage_state[$] != state) begin
        damage_state.push_back(state);
        damage_first.push_back(cycle);
        damage_last.push_back(cycle);
      end else begin
        damage_last[$] = cycle;
      end
      axil_read(AddrPermValid, valid, response);
      if (valid[bank] !== 1'b1) damage_invalid_reads++;
      if (wanted >= 0) begin
        found = state == wanted;
      end else begin
        if (state != 0) quiet = -1;
        else if (quiet < 0) quiet = cycle;
        found = quiet >= 0 && cycle - quiet >= DamageQuiet;
      end
    end
    check(found, $sformatf("%s: %s not seen within %0d cycles, STATUS %h", what,
                           wanted >= 0 ? damage_name(wanted) : "the end of every build", limit, data));
  endtask

  // The runs seen since the commit, without those shorter than DamageShortRun, must be the rebuild
  // that runs at the commit, the committed bank's own rebuild and then its build, both with the
  // commit pending, and the remaining rebuilds of the other banks in bank order.
  task automatic damage_sequence(input int bank, input int others[$], input string what);
    int kept[$];
    int kept_first[$];
    int expected[$];
    int running;
    int length;
    bit same;
    for (int index = 0; index < damage_state.size(); index++) begin
      if (damage_last[index] - damage_first[index] < DamageShortRun && index + 1 < damage_state.size()) begin
        continue;
      end
      if (kept.size() > 0 && kept[$] == damage_state[index]) continue;
      kept.push_back(damage_state[index]);
      kept_first.push_back(damage_first[index]);
    end
    $display("%s: STATUS showed %s", what, damage_list(kept));
    running = kept.size() > 0 ? kept[0] : 0;
    check(running[5:4] == 2'b11 && int'(running[3:0]) != bank && int'(running[3:0]) inside {others},
          $sformatf("%s: STATUS showed %s after the commit, pending behind a rebuild of bank %p expected",
                    what, damage_name(running), others));
    expected.push_back(running);
    expected.push_back(32'h30 | bank);
    expected.push_back(32'h20 | bank);
    foreach (others[index]) begin
      if (others[index] > int'(running[3:0])) expected.push_back(32'h10 | others[index]);
    end
    expected.push_back(0);
    same = kept.size() == expected.size();
    foreach (kept[index]) if (same && kept[index] != expected[index]) same = 1'b0;
    check(same, $sformatf("%s: STATUS showed %s, expected %s", what, damage_list(kept),
                                      damage_list(expected)));
    for (int index = 1; index + 1 < kept.size(); index++) begin
      if (kept[index] == (32'h30 | bank) || kept[index] == (32'h20 | bank)) begin
        length = kept_first[index+1] - kept_first[index];
        $display("MEASURE %s: %s shown for %0d cycles", what, damage_name(kept[index]), length);
        check(length >= CtlBitBuild - CtlBuildSlack && length <= CtlBitBuild + CtlBuildSlack,
              $sformatf("%s: %s shown for %0d cycles, a build takes %0d", what,
                        damage_name(kept[index]), length, CtlBitBuild));
      end
    end
    check(damage_invalid_reads == 0, $sformatf(
          "%s: bank %0d invalid in %0d PERM_VALID reads while its commit waited and built", what,
          bank, damage_invalid_reads));
  endtask

  // PERM_COMMIT of the bank of PERM_CTRL, which is valid with its full count and damaged, while a
  // rebuild of another bank runs
  task automatic damage_commit(input int bank, input string what);
    logic [31:0] data;
    ctl_status(data);
    check(data[CtlStatusBuild] === 1'b0 && data[CtlStatusRebuild] === 1'b1 &&
          int'(data[CtlStatusBank+:4]) != bank, $sformatf(
          "%s: STATUS %h before the commit, a rebuild of another bank than %0d expected", what, data,
          bank));
    damage_clear_runs();
    write_expect(AddrPermCommit, 32'd1, 4'hf, RespOkay);
    $display("%0d: %s: PERM_COMMIT of bank %0d answered", cycle, what, bank);
  endtask

  // the record of a job that must match the model; every packet of a job leaves before its
  // record, so a missing packet is reported rather than waited for
  task automatic damage_clean_record(input int job);
    damage_wait_record(job);
    check(job_packets_got[job] == job_packets_expected[job], $sformatf(
          "job tag %02x: %0d of %0d packets before its record", job_tag[job], job_packets_got[job],
          job_packets_expected[job]));
  endtask

  task automatic damage_wait_record(input int job);
    int waited = 0;
    while (records_got <= job && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(records_got > job, $sformatf("job tag %02x: no record after %0d cycles", job_tag[job],
                                       waited));
  endtask

  task automatic ctl_commit_damage_test();
    int inverse_job = 0;
    int inverse_first = 1;
    int inverse_second = 2;
    int chain_job = 3;
    int forward_job = 4;
    int forward_waiting = 5;
    int side_job = 6;
    int refused = 7;
    int last = 8;
    int first_header;
    int answer;
    int waited;
    logic [31:0] data;
    logic [31:0] loaded;
    logic [31:0] cleared;
    logic [1:0] response;
    string what;
    if (job_count != 9) $fatal(1, "the commit damage test needs a case of nine jobs");
    ctl_expect_invalid(refused);
    ctl_unprocessed[refused] = 1'b1;
    ctl_start(7'h20);

    // inverse direction: banks 2, 3 and 9 damaged by one job, bank 9 committed while 2 or 3
    // rebuilds, a job on bank 9 pushed then and one during its own rebuild
    what = "commit of a bank with a damaged inverse direction";
    first_header = ctl_valid_tag.size();
    ctl_play_job();
    read_expect(AddrPermValid, 32'h0000_020c, 32'h0000_020c, {what, ": PERM_VALID before the job"});
    ctl_expect_parity(inverse_job);
    damage_flip_inverse(2);
    damage_flip_inverse(3);
    damage_flip_inverse(DamageInverseBank);
    ctl_send_blocks(inverse_job, 1'b1, 1'b1);
    ctl_wait_record(inverse_job);
    check(ctl_late_packets(inverse_job, first_header, -1) == 0, $sformatf(
          "PARITY job tag %02x: a packet, each user found its bank damaged", job_tag[inverse_job]));
    ctl_table_irq(32'h0000_0009, {what, ": after the damaged job"});
    damage_commit(DamageInverseBank, what);
    ctl_play_job();
    ctl_send_blocks(inverse_first, 1'b1, 1'b1);
    damage_poll(DamageInverseBank, 32'h30 | DamageInverseBank, 3 * CtlBitBuild, what);
    ctl_play_job();
    ctl_send_blocks(inverse_second, 1'b1, 1'b1);
    damage_poll(DamageInverseBank, -1, 4 * CtlBitBuild, what);
    damage_sequence(DamageInverseBank, '{2, 3}, what);
    read_expect(AddrPermValid, 32'h0000_020c, 32'h0000_020c, {what, ": PERM_VALID after the build"});
    damage_clean_record(inverse_first);
    damage_clean_record(inverse_second);
    ctl_table_irq(32'h0000_0001, {what, ": after the jobs on the committed bank"});

    // forward direction: lane reads damage banks 4 to 7, then the gather of a user released at its
    // cap damages T of bank 10, which is committed while the lower banks rebuild. Its other user
    // goes on with bank 8, so that the job never waits for bank 10. A job on bank 10 is pushed
    // during the commit's build.
    what = "commit of a bank with a damaged forward direction";
    first_header = ctl_valid_tag.size();
    ctl_play_job();
    ctl_play_job();
    read_expect(AddrPermValid, 32'h0000_05f0, 32'h0000_05f0, {what, ": PERM_VALID before the jobs"});
    ctl_expect_parity(chain_job);
    ctl_expect_parity(forward_job);
    for (int bank = 4; bank < 8; bank++) damage_flip_inverse(bank);
    ctl_rebuild_arm(forward_job, DamageForwardBank, CtlTableWords + 41, 1'b0);
    ctl_send_ahead(chain_job, forward_job);
    ctl_wait_record(chain_job);
    check(ctl_late_packets(chain_job, first_header, -1) == 0, $sformatf(
          "PARITY job tag %02x: a packet, each user found its bank damaged", job_tag[chain_job]));
    ctl_wait_record(forward_job);
    ctl_rebuild_flip_check(forward_job, DamageForwardBank, 1'b0, first_header);
    ctl_table_irq(32'h0000_0009, {what, ": after the damaged jobs"});
    damage_commit(DamageForwardBank, what);
    damage_poll(DamageForwardBank, 32'h20 | DamageForwardBank, 4 * CtlBitBuild, what);
    ctl_play_job();
    ctl_send_blocks(forward_waiting, 1'b1, 1'b1);
    damage_poll(DamageForwardBank, -1, 4 * CtlBitBuild, what);
    damage_sequence(DamageForwardBank, '{4, 5, 6, 7}, what);
    read_expect(AddrPermValid, 32'h0000_05f0, 32'h0000_05f0, {what, ": PERM_VALID after the build"});
    damage_clean_record(forward_waiting);
    ctl_table_irq(32'h0000_0001, {what, ": after the job on the committed bank"});

    // a PERM_DATA past the full count of bank 11 while bank 12 rebuilds, a push naming bank 11,
    // and a commit with the wrong count, which fails at once beside the rebuild
    what = "load past the table length";
    first_header = ctl_valid_tag.size();
    ctl_play_job();
    ctl_expect_parity(side_job);
    damage_flip_inverse(DamageSideBank);
    ctl_send_blocks(side_job, 1'b1, 1'b1);
    ctl_wait_record(side_job);
    check(ctl_late_packets(side_job, first_header, -1) == 0, $sformatf(
          "PARITY job tag %02x: a packet, its first user found bank %0d damaged", job_tag[side_job],
          DamageSideBank));
    ctl_table_irq(32'h0000_0009, {what, ": after the damaged job"});
    ctl_build_status(1'b0, 1'b1, DamageSideBank, {what, ": before the extra entry"});
    axil_read(AddrPermValid, loaded, response);
    check(loaded[DamageLoadBank] === 1'b1, $sformatf("%s: PERM_VALID %h, bank %0d valid expected",
                                                     what, loaded, DamageLoadBank));
    write_expect(AddrPermData, 32'd5, 4'hf, RespOkay);
    repeat (2) @(negedge clk);
    axil_read(AddrPermValid, cleared, response);
    check(cleared[15:0] === (loaded[15:0] & ~(16'd1 << DamageLoadBank)), $sformatf(
          "%s: PERM_VALID %h after the extra entry, was %h, only bank %0d cleared expected", what,
          cleared, loaded, DamageLoadBank));
    ctl_table_irq(32'h0000_0000, {what, ": after the extra entry"});
    ctl_play_job();
    waited = 0;
    while (records_got <= refused && waited < DamageRecordWait) begin
      @(negedge clk);
      waited++;
    end
    check(records_got > refused, $sformatf(
          "%s: job tag %02x, pushed on bank %0d after the extra entry, has no record after %0d cycles",
          what, job_tag[refused], DamageLoadBank, waited));

    // a job that was taken as valid waits for blocks that never come, so it is aborted
    if (records_got <= refused) write_expect(AddrAbort, 32'(job_tag[refused]), 4'hf, RespOkay);
    ctl_wait_record(refused);
    ctl_table_irq(32'h0000_0001, {what, ": after the INVALID job"});
    ctl_build_status(1'b0, 1'b1, DamageSideBank, {what, ": before the commit"});
    write_expect(AddrPermCommit, 32'd1, 4'hf, RespOkay);
    answer = axil_write_answer;
    ctl_build_status(1'b0, 1'b1, DamageSideBank, {what, ": after the commit"});
    while (cycle < answer + DamageFailCycles + 1) @(negedge clk);
    read_expect(AddrIrqStatus, 32'h0000_0020, 32'h0000_002f, $sformatf(
                "%s: IRQ_STATUS %0d cycles after the commit was answered", what,
                DamageFailCycles));
    check(irq === 1'b1, $sformatf("%s: irq low with IRQ_STATUS bit 5 set and enabled", what));
    ctl_build_status(1'b0, 1'b1, DamageSideBank, {what, ": after the failed commit"});
    read_expect(AddrPermValid, cleared, 32'h0000_ffff, {what, ": PERM_VALID after the failed commit"});
    write_expect(AddrIrqStatus, 32'h0000_007f, 4'hf, RespOkay);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, $sformatf("%s: irq high after IRQ_STATUS was cleared", what));

    // bank 11 loaded again, and every committed or rebuilt bank in one job
    ctl_play_job();
    ctl_send_blocks(last, 1'b1, 1'b1);
    damage_clean_record(last);
    ctl_table_irq(32'h0000_0001, "after the last job");
    fault_end_without_taps();
  endtask
`endif
