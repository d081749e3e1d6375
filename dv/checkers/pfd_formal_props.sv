// the properties of the proofs in formal/, as concurrent assertions for simulation
/* verilator lint_off DECLFILENAME */

module pfd_fft_framer_props (
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic [31:0] s_tdata,
    input logic [24:0] s_tuser,
    input logic        s_tlast,
    input logic        job_valid,
    input logic [15:0] job_block,
    input logic [ 7:0] job_prefix,
    input logic        job_slot,
    input logic        job_slot_free,
    input logic        job_stop,
    input logic        job_waiting,
    input logic        done,
    input logic [ 1:0] done_code,
    input logic        capture_beat,
    input logic        start_wait,
    input logic        write_valid,
    input logic        write_slot,
    input logic        write_half,
    input logic [ 7:0] write_addr,
    input logic [63:0] write_data,
    input logic        capturing
);

  localparam int BlockSamples = 1024;
  localparam int PrefixMin = 16;
  localparam int PrefixMax = 128;
  localparam int CountWidth = 11;
  localparam logic [1:0] CodeOk = 2'd0;
  localparam logic [1:0] CodeMalformed = 2'd1;
  localparam logic [1:0] CodeMissing = 2'd2;

  function automatic logic [7:0] check_of(input logic [15:0] number);
    logic [23:0] remainder;
    remainder = {number, 8'h00};
    for (int position = 23; position >= 8; position--) begin
      if (remainder[position]) begin
        remainder = remainder ^ (24'h107 << (position - 8));
      end
    end
    return remainder[7:0];
  endfunction

  logic [15:0] beat_number;
  logic [15:0] number_ahead;
  logic        start_ok;
  logic        number_match;
  logic        number_newer;
  logic        take;

  assign beat_number  = s_tuser[16:1];
  assign start_ok     = s_tuser[0] && s_tuser[24:17] == check_of(beat_number);
  assign number_ahead = beat_number - job_block;
  assign number_match = number_ahead == 16'd0;
  assign number_newer = number_ahead != 16'd0 && number_ahead < 16'h8000;
  assign take         = s_tvalid && s_tready;

  // reference framer
  logic                  in_block;
  logic [CountWidth-1:0] count;
  logic [           7:0] prefix;
  logic                  slot;
  logic [           9:0] words;
  logic [          31:0] even;

  logic                  bind_expected;
  logic                  capture_expected;
  logic                  wait_expected;
  logic [CountWidth-1:0] block_last;
  logic [CountWidth-1:0] index;
  logic                  sample_expected;
  logic                  ends_here;
  logic                  ends_ok;
  logic                  ready_expected;
  logic                  done_expected;
  logic [           1:0] code_expected;

  assign bind_expected = take && start_ok && !in_block && enable && job_valid && number_match &&
      !job_stop;
  assign capture_expected = bind_expected || (take && in_block);
  assign wait_expected = s_tvalid && start_ok && !in_block && enable && job_valid &&
      number_match && !job_slot_free;
  assign block_last = CountWidth'(prefix) + CountWidth'(BlockSamples - 1);
  assign index = count - CountWidth'(prefix);
  assign sample_expected = take && in_block && count >= CountWidth'(prefix);
  assign ends_here = s_tvalid && in_block && (start_ok || s_tlast || count == block_last);
  assign ends_ok = ends_here && !start_ok && s_tlast && count == block_last;

  always_comb begin
    ready_expected = 1'b1;
    if (start_ok) begin
      ready_expected = !(in_block || (enable && job_valid &&
          (number_newer || (number_match && !job_slot_free))) ||
          (enable && !job_valid && job_waiting));
    end
    done_expected = ends_here;
    code_expected = ends_ok ? CodeOk : CodeMalformed;
    if (!in_block && s_tvalid && start_ok && enable && job_valid && number_newer) begin
      done_expected = 1'b1;
      code_expected = CodeMissing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 1'b0;
      count    <= '0;
      prefix   <= '0;
      slot     <= 1'b0;
      words    <= '0;
    end else if (job_stop) begin
      in_block <= 1'b0;
    end else if (bind_expected) begin
      in_block <= 1'b1;
      count    <= CountWidth'(1);
      prefix   <= job_prefix;
      slot     <= job_slot;
      words    <= '0;
    end else if (ends_here) begin
      in_block <= 1'b0;
    end else if (take && in_block) begin
      count <= count + 1'b1;
      if (sample_expected && index[0]) begin
        words <= words + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_expected && !index[0]) begin
      even <= s_tdata;
    end
  end

  // set by a stop until a valid start beat binds the next block
  logic stop_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_quiet <= 1'b0;
    end else if (job_stop) begin
      stop_quiet <= 1'b1;
    end else if (bind_expected) begin
      stop_quiet <= 1'b0;
    end
  end

  // environment
  framer_prefix_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job_prefix >= 8'(PrefixMin) && job_prefix <= 8'(PrefixMax))
  else $error("%m: job prefix %0d outside the valid range", $sampled(job_prefix));

  framer_stop_served :
  assert property (@(posedge clk) disable iff (!rst_n) job_stop |-> job_valid)
  else $error("%m: stop without a job");

  // resynchronization
  framer_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) capturing == in_block)
  else $error("%m: capture state differs from the reference");

  no_capture_outside_block :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> in_block)
  else $error("%m: sample written outside a bound block");

  discard_without_stall :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid && !start_ok |-> s_tready)
  else $error("%m: beat that is no start beat was held");

  ready_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n) s_tvalid |-> s_tready == ready_expected)
  else $error("%m: tready %0d, expected %0d", $sampled(s_tready), $sampled(ready_expected));

  // reception stop
  nothing_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_quiet |-> !write_valid && !capturing)
  else $error("%m: capture or sample write after a stop, before the next start beat");

  capture_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n) capture_beat == capture_expected)
  else
    $error(
        "%m: capture_beat %0d, expected %0d", $sampled(capture_beat), $sampled(capture_expected)
    );

  wait_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n) start_wait == wait_expected)
  else $error("%m: start_wait %0d, expected %0d", $sampled(start_wait), $sampled(wait_expected));

  // block length
  done_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n) done == done_expected)
  else $error("%m: done %0d, expected %0d", $sampled(done), $sampled(done_expected));

  code_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_code == code_expected)
  else $error("%m: code %0d, expected %0d", $sampled(done_code), $sampled(code_expected));

  ok_block_length :
  assert property (@(posedge clk) disable iff (!rst_n) done && done_code == CodeOk |->
      take && s_tlast && count == block_last && words == 10'd511 && write_valid)
  else $error("%m: block reported OK after %0d beats", $sampled(count) + 1);

  wrong_length_malformed :
  assert property (@(posedge clk) disable iff (!rst_n) ends_here && !ends_ok |->
      done && done_code == CodeMalformed)
  else $error("%m: block of the wrong length not reported MALFORMED");

  // samples in order into the bound slot
  write_as_specified :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == (sample_expected && index[0]))
  else
    $error(
        "%m: write_valid %0d, expected %0d",
        $sampled(
            write_valid
        ),
        $sampled(
            sample_expected && index[0]
        )
    );

  write_place :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |->
      !index[10] && write_slot == slot && write_half == index[9] && write_addr == index[8:1])
  else $error("%m: sample word written to the wrong place");

  write_content :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_data == {s_tdata, even})
  else $error("%m: sample word does not hold the block's samples");

  ok_block_seen :
  cover property (@(posedge clk) disable iff (!rst_n) done && done_code == CodeOk);

  malformed_seen :
  cover property (@(posedge clk) disable iff (!rst_n) done && done_code == CodeMalformed);

  stop_in_capture_seen :
  cover property (@(posedge clk) disable iff (!rst_n) job_stop && in_block);

  start_wait_seen :
  cover property (@(posedge clk) disable iff (!rst_n) start_wait);

  held_for_waiting_job_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && start_ok && !in_block && enable && !job_valid && job_waiting);

endmodule

bind pfd_fft_framer pfd_fft_framer_props u_framer_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (enable),
    .s_tvalid     (s_tvalid),
    .s_tready     (s_tready),
    .s_tdata      (s_tdata),
    .s_tuser      (s_tuser),
    .s_tlast      (s_tlast),
    .job_valid    (job_valid),
    .job_block    (job_block),
    .job_prefix   (job_prefix),
    .job_slot     (job_slot),
    .job_slot_free(job_slot_free),
    .job_stop     (job_stop),
    .job_waiting  (job_waiting),
    .done         (done),
    .done_code    (done_code),
    .capture_beat (capture_beat),
    .start_wait   (start_wait),
    .write_valid  (write_valid),
    .write_slot   (write_slot),
    .write_half   (write_half),
    .write_addr   (write_addr),
    .write_data   (write_data),
    .capturing    (capturing)
);

module pfd_fft_binder_props (
    input logic        clk,
    input logic        rst_n,
    input logic        bind_valid,
    input logic        bind_slot,
    input logic [15:0] bind_block,
    input logic [ 3:0] bind_mask,
    input logic [ 7:0] bind_prefix,
    input logic        release_valid,
    input logic        release_slot,
    input logic        stop_valid,
    input logic        stop_slot,
    input logic [ 3:0] done,
    input logic [ 7:0] done_code,
    input logic [ 3:0] capture_beat,
    input logic [ 3:0] start_wait,
    input logic [ 3:0] job_valid,
    input logic [63:0] job_block,
    input logic [31:0] job_prefix,
    input logic [ 3:0] job_slot,
    input logic [ 3:0] job_slot_free,
    input logic [ 3:0] job_stop,
    input logic        rx_done,
    input logic        rx_slot,
    input logic [ 3:0] rx_code,
    input logic [ 1:0] rx_beat
);

  localparam int Ports = 4;
  localparam int Live = 4;
  localparam int PositionWidth = 2;
  localparam int ReportLatency = 3;
  localparam logic [1:0] CodeMalformed = 2'd1;
  localparam logic [1:0] CodeMissing = 2'd2;
  localparam logic [3:0] StatusOk = 4'd0;
  localparam logic [3:0] StatusMalformed = 4'd4;
  localparam logic [3:0] StatusMissing = 4'd5;

  // live jobs from announcement to slot release, oldest first
  logic [              2:0] live_count;
  logic [         Live-1:0] reported;
  logic [         Live-1:0] slot;
  logic [             15:0] block            [ Live];
  logic [              7:0] prefix           [ Live];
  logic [        Ports-1:0] finished         [ Live];
  logic [        Ports-1:0] malformed        [ Live];
  logic [        Ports-1:0] missing          [ Live];
  logic [              1:0] report_wait;
  logic [              2:0] reported_count;
  logic [PositionWidth-1:0] report_position;
  logic                     report_due;
  logic [              3:0] code_expected;
  logic                     release_here;
  logic [PositionWidth-1:0] release_position;
  logic [        Ports-1:0] serve_any;
  logic [PositionWidth-1:0] served           [Ports];
  logic [        Ports-1:0] free_expected;
  logic                     stop_dropped;
  logic                     stop_here;
  logic [PositionWidth-1:0] stop_position;
  logic                     stop_new;
  logic [              2:0] stop_matches;

  always_comb begin
    reported_count = '0;
    for (int position = 0; position < Live; position++) begin
      reported_count = reported_count + 3'(3'(position) < live_count && reported[position]);
    end
    report_position = PositionWidth'(reported_count);
    report_due = reported_count < live_count && finished[report_position] == {Ports{1'b1}};
    code_expected = |malformed[report_position] ? StatusMalformed :
        |missing[report_position] ? StatusMissing : StatusOk;

    release_here = 1'b0;
    release_position = '0;
    for (int position = Live - 1; position >= 0; position--) begin
      if (release_valid && 3'(position) < reported_count && slot[position] == release_slot) begin
        release_here = 1'b1;
        release_position = PositionWidth'(position);
      end
    end

    for (int port = 0; port < Ports; port++) begin
      serve_any[port] = 1'b0;
      served[port] = '0;
      for (int position = Live - 1; position >= 0; position--) begin
        if (3'(position) < live_count && !finished[position][port]) begin
          serve_any[port] = 1'b1;
          served[port] = PositionWidth'(position);
        end
      end
      free_expected[port] = 1'b1;
      for (int position = 0; position < Live; position++) begin
        if (PositionWidth'(position) < served[port] && slot[position] == slot[served[port]]) begin
          free_expected[port] = 1'b0;
        end
      end
    end

    // a stop names the unreported job on its slot, the one announced with it included, and has
    // no effect in the cycle of the report of its slot's job
    stop_dropped = stop_valid && rx_done && slot[report_position] == stop_slot;
    stop_here = 1'b0;
    stop_position = '0;
    stop_new = stop_valid && !stop_dropped && bind_valid && bind_slot == stop_slot;
    stop_matches = 3'(bind_valid && bind_slot == stop_slot);
    for (int position = 0; position < Live; position++) begin
      if (3'(position) < live_count && !reported[position] && slot[position] == stop_slot) begin
        stop_here = stop_valid && !stop_dropped;
        stop_position = PositionWidth'(position);
        stop_matches = stop_matches + 3'd1;
      end
    end
  end

  // results, stop, report, release with the younger jobs moving up, then the announcement
  logic [      2:0] count_next;
  logic [ Live-1:0] reported_next;
  logic [ Live-1:0] slot_next;
  logic [     15:0] block_next    [Live];
  logic [      7:0] prefix_next   [Live];
  logic [Ports-1:0] finished_next [Live];
  logic [Ports-1:0] malformed_next[Live];
  logic [Ports-1:0] missing_next  [Live];

  always_comb begin
    count_next     = live_count;
    reported_next  = reported;
    slot_next      = slot;
    block_next     = block;
    prefix_next    = prefix;
    finished_next  = finished;
    malformed_next = malformed;
    missing_next   = missing;
    for (int port = 0; port < Ports; port++) begin
      if (done[port]) begin
        finished_next[served[port]][port]  = 1'b1;
        malformed_next[served[port]][port] = done_code[2*port+:2] == CodeMalformed;
        missing_next[served[port]][port]   = done_code[2*port+:2] == CodeMissing;
      end
    end
    if (stop_here) begin
      finished_next[stop_position] = {Ports{1'b1}};
    end
    if (rx_done) begin
      reported_next[report_position] = 1'b1;
    end
    if (release_here) begin
      for (int position = 0; position < Live - 1; position++) begin
        if (PositionWidth'(position) >= release_position) begin
          reported_next[position]  = reported_next[position+1];
          slot_next[position]      = slot_next[position+1];
          block_next[position]     = block_next[position+1];
          prefix_next[position]    = prefix_next[position+1];
          finished_next[position]  = finished_next[position+1];
          malformed_next[position] = malformed_next[position+1];
          missing_next[position]   = missing_next[position+1];
        end
      end
      count_next = count_next - 1'b1;
    end
    if (bind_valid && count_next < 3'(Live)) begin
      reported_next[PositionWidth'(count_next)]  = 1'b0;
      slot_next[PositionWidth'(count_next)]      = bind_slot;
      block_next[PositionWidth'(count_next)]     = bind_block;
      prefix_next[PositionWidth'(count_next)]    = bind_prefix;
      finished_next[PositionWidth'(count_next)]  = stop_new ? {Ports{1'b1}} : ~bind_mask;
      malformed_next[PositionWidth'(count_next)] = '0;
      missing_next[PositionWidth'(count_next)]   = '0;
      count_next                                 = count_next + 1'b1;
    end
  end

  // beats and waiting start beats by the slot of the job served, and the rank among the unreported
  // jobs of the oldest job that had one, two cycles late, with the reports since the beat
  logic [1:0] beat_slot;
  logic       beat_any;
  logic [1:0] beat_rank;
  logic [1:0] beat_slot_1;
  logic [1:0] beat_slot_2;
  logic [1:0] beat_any_delay;
  logic [1:0] beat_rank_1;
  logic [1:0] beat_rank_2;
  logic [1:0] report_delay;
  logic [2:0] beat_reports;

  always_comb begin
    beat_slot = '0;
    beat_any  = 1'b0;
    beat_rank = '0;
    for (int port = 0; port < Ports; port++) begin
      if ((capture_beat[port] || start_wait[port]) && serve_any[port]) begin
        beat_slot[slot[served[port]]] = 1'b1;
        if (!beat_any || 2'(3'(served[port]) - reported_count) < beat_rank) begin
          beat_rank = 2'(3'(served[port]) - reported_count);
        end
        beat_any = 1'b1;
      end
    end
    beat_reports = 3'(report_delay[1]) + 3'(report_delay[0]) + 3'(rx_done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_slot_1    <= '0;
      beat_slot_2    <= '0;
      beat_any_delay <= '0;
      beat_rank_1    <= '0;
      beat_rank_2    <= '0;
      report_delay   <= '0;
    end else begin
      beat_slot_1    <= beat_slot;
      beat_slot_2    <= beat_slot_1;
      beat_any_delay <= {beat_any_delay[0], beat_any};
      beat_rank_1    <= beat_rank;
      beat_rank_2    <= beat_rank_1;
      report_delay   <= {report_delay[0], rx_done};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_count  <= '0;
      reported    <= '0;
      slot        <= '0;
      report_wait <= '0;
      for (int position = 0; position < Live; position++) begin
        block[position]     <= '0;
        prefix[position]    <= '0;
        finished[position]  <= '0;
        malformed[position] <= '0;
        missing[position]   <= '0;
      end
    end else begin
      live_count  <= count_next;
      reported    <= reported_next;
      slot        <= slot_next;
      block       <= block_next;
      prefix      <= prefix_next;
      finished    <= finished_next;
      malformed   <= malformed_next;
      missing     <= missing_next;
      report_wait <= (report_due && !rx_done) ? report_wait + 1'b1 : 2'd0;
    end
  end

  // environment
  binder_announce_room :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |->
      live_count - reported_count <= 3'd1 && (live_count < 3'(Live) || release_here))
  else
    $error(
        "%m: job announced with %0d live and %0d reported jobs",
        $sampled(
            live_count
        ),
        $sampled(
            reported_count
        )
    );

  binder_release_reported :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> release_here)
  else $error("%m: release of slot %0d that no reported job holds", $sampled(release_slot));

  binder_done_served :
  assert property (@(posedge clk) disable iff (!rst_n) (done & ~job_valid) == '0)
  else $error("%m: framer finished a job it does not serve");

  binder_capture_served :
  assert property (@(posedge clk) disable iff (!rst_n) (capture_beat & ~job_valid) == '0)
  else $error("%m: framer captured a beat without a job");

  binder_wait_served :
  assert property (@(posedge clk) disable iff (!rst_n) (start_wait & ~job_valid) == '0)
  else $error("%m: framer waits for a slot without a job");

  binder_stop_names_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_valid && !stop_dropped |-> stop_matches <= 3'd1)
  else $error("%m: stop of slot %0d names two unreported jobs", $sampled(stop_slot));

  // reception stop, and the beats by slot two cycles late
  stop_to_server :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_stop == ({Ports{stop_here}} & serve_any & {
    served[3] == stop_position,
    served[2] == stop_position,
    served[1] == stop_position,
    served[0] == stop_position
  }))
  else $error("%m: stop reached ports %b", $sampled(job_stop));

  report_cycle_stop_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) stop_dropped |-> job_stop == '0)
  else $error("%m: stop in the report cycle of slot %0d reached a port", $sampled(stop_slot));

  beat_by_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rx_beat == beat_slot_2)
  else $error("%m: rx_beat %b, expected %b", $sampled(rx_beat), $sampled(beat_slot_2));

  beat_before_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_any_delay[1] |-> beat_reports <= 3'(beat_rank_2))
  else $error("%m: beat shows after the report of its job");

  // each port serves the oldest job it has not finished, and gets its slot only when no older live
  // job holds it
  for (genvar port = 0; port < Ports; port++) begin : g_port
    oldest_job_served :
    assert property (@(posedge clk) disable iff (!rst_n) job_valid[port] == serve_any[port])
    else
      $error(
          "%m: port %0d job_valid %0d, expected %0d",
          port,
          $sampled(
              job_valid[port]
          ),
          $sampled(
              serve_any[port]
          )
      );

    served_job_fields :
    assert property (@(posedge clk) disable iff (!rst_n) job_valid[port] |->
        job_block[port*16+:16] == block[served[port]] &&
        job_prefix[port*8+:8] == prefix[served[port]] && job_slot[port] == slot[served[port]])
    else $error("%m: port %0d offered the wrong job", port);

    slot_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[port] && job_slot_free[port] |-> free_expected[port])
    else
      $error(
          "%m: port %0d offered slot %0d that an older live job holds",
          port,
          $sampled(
              job_slot[port]
          )
      );

    slot_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[port] && free_expected[port] |-> job_slot_free[port])
    else
      $error(
          "%m: port %0d kept slot %0d that no older live job holds", port, $sampled(job_slot[port])
      );
  end

  // every announced job is reported once, in order, within the report latency
  report_of_complete_job :
  assert property (@(posedge clk) disable iff (!rst_n) rx_done |-> report_due)
  else $error("%m: report without a complete unreported job");

  report_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_done |-> rx_slot == slot[report_position] && rx_code == code_expected)
  else
    $error(
        "%m: report slot %0d code %0d, expected slot %0d code %0d",
        $sampled(
            rx_slot
        ),
        $sampled(
            rx_code
        ),
        $sampled(
            slot[report_position]
        ),
        $sampled(
            code_expected
        )
    );

  report_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) report_wait == 2'(ReportLatency) |-> rx_done)
  else $error("%m: complete job not reported within %0d cycles", ReportLatency);

  report_seen :
  cover property (@(posedge clk) disable iff (!rst_n) rx_done);

  slot_wait_seen :
  cover property (@(posedge clk) disable iff (!rst_n) job_valid[0] && !job_slot_free[0]);

  stop_seen :
  cover property (@(posedge clk) disable iff (!rst_n) stop_here && job_stop != '0);

  beat_both_slots_seen :
  cover property (@(posedge clk) disable iff (!rst_n) rx_beat == 2'b11);

endmodule

bind pfd_fft_binder pfd_fft_binder_props u_binder_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .bind_valid   (bind_valid),
    .bind_slot    (bind_slot),
    .bind_block   (bind_block),
    .bind_mask    (bind_mask),
    .bind_prefix  (bind_prefix),
    .release_valid(release_valid),
    .release_slot (release_slot),
    .stop_valid   (stop_valid),
    .stop_slot    (stop_slot),
    .done         (done),
    .done_code    (done_code),
    .capture_beat (capture_beat),
    .start_wait   (start_wait),
    .job_valid    (job_valid),
    .job_block    (job_block),
    .job_prefix   (job_prefix),
    .job_slot     (job_slot),
    .job_slot_free(job_slot_free),
    .job_stop     (job_stop),
    .rx_done      (rx_done),
    .rx_slot      (rx_slot),
    .rx_code      (rx_code),
    .rx_beat      (rx_beat)
);

module pfd_ctl_queue_props (
    input logic         clk,
    input logic         rst_n,
    input logic         push_valid,
    input logic [116:0] push_desc,
    input logic [  4:0] count,
    input logic         job_valid,
    input logic [116:0] job_desc,
    input logic         job_take,
    input logic         retire_valid,
    input logic [  3:0] retire_code,
    input logic         abort_valid,
    input logic         abort_all,
    input logic [  7:0] abort_tag,
    input logic         status_tvalid,
    input logic         status_tready,
    input logic [ 31:0] status_tdata,
    input logic         status_tlast,
    input logic         record_sent
);

  localparam int Depth = 16;
  localparam int PointerWidth = 4;
  localparam int CountWidth = 5;
  localparam int RecordBeats = 4;
  localparam int TagAt = 0;
  localparam int InvalidAt = 116;
  localparam logic [3:0] CodeAborted = 4'd3;

  logic [       Depth-1:0] held;
  logic [       Depth-1:0] taken;
  logic [       Depth-1:0] retired;
  logic [       Depth-1:0] invalid;
  logic [             7:0] tag                 [Depth];
  logic [             3:0] code                [Depth];
  logic [PointerWidth-1:0] head;
  logic [PointerWidth-1:0] tail;
  logic [  CountWidth-1:0] jobs;
  logic [PointerWidth-1:0] take_order          [Depth];
  logic [PointerWidth-1:0] order_read;
  logic [PointerWidth-1:0] order_write;
  logic [  CountWidth-1:0] order_count;
  logic                    retire_pending;
  logic [PointerWidth-1:0] retire_index;
  logic [             3:0] retire_pending_code;
  logic [             1:0] beat;
  logic                    record_beat;
  logic                    record_done;
  logic                    record_due;
  logic                    offer_exists;
  logic [PointerWidth-1:0] offer_index;
  logic                    take_here;
  logic [       Depth-1:0] abort_hit;

  assign record_beat = status_tvalid && status_tready;
  assign record_done = record_beat && beat == 2'(RecordBeats - 1);
  assign take_here   = job_take && job_valid;

  always_comb begin
    offer_exists = 1'b0;
    offer_index  = head;
    for (int offset = Depth - 1; offset >= 0; offset--) begin
      if (CountWidth'(offset) < jobs && !taken[PointerWidth'(head + offset)] &&
          !retired[PointerWidth'(head + offset)]) begin
        offer_exists = 1'b1;
        offer_index  = PointerWidth'(head + offset);
      end
    end
    for (int index = 0; index < Depth; index++) begin
      abort_hit[index] = abort_valid && held[index] && !taken[index] && !retired[index] &&
          !invalid[index] && !(take_here && offer_index == PointerWidth'(index)) &&
          (abort_all || tag[index] == abort_tag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held           <= '0;
      taken          <= '0;
      retired        <= '0;
      head           <= '0;
      tail           <= '0;
      jobs           <= '0;
      order_read     <= '0;
      order_write    <= '0;
      order_count    <= '0;
      retire_pending <= 1'b0;
      beat           <= '0;
      record_due     <= 1'b0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        if (abort_hit[index]) begin
          retired[index] <= 1'b1;
          code[index]    <= CodeAborted;
        end
      end
      retire_pending <= retire_valid;
      if (retire_valid) begin
        retire_index        <= take_order[order_read];
        retire_pending_code <= retire_code;
        order_read          <= order_read + 1'b1;
      end
      if (retire_pending) begin
        retired[retire_index] <= 1'b1;
        code[retire_index]    <= retire_pending_code;
      end
      if (take_here) begin
        taken[offer_index]      <= 1'b1;
        take_order[order_write] <= offer_index;
        order_write             <= order_write + 1'b1;
      end
      order_count <= order_count + CountWidth'(take_here) - CountWidth'(retire_valid);
      if (record_beat) begin
        beat <= beat + 1'b1;
      end
      if (record_done) begin
        held[head] <= 1'b0;
        head       <= head + 1'b1;
      end
      if (push_valid) begin
        held[tail]    <= 1'b1;
        taken[tail]   <= 1'b0;
        retired[tail] <= 1'b0;
        invalid[tail] <= push_desc[InvalidAt];
        tag[tail]     <= push_desc[TagAt+:8];
        tail          <= tail + 1'b1;
      end
      jobs <= jobs + CountWidth'(push_valid) - CountWidth'(record_done);
      record_due <= held[head] && retired[head] && !status_tvalid;
    end
  end

  // environment
  queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> jobs < CountWidth'(Depth) || record_done)
  else $error("%m: push into a full queue");

  queue_retire_taken :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> order_count != '0)
  else $error("%m: retirement without a taken job");

  // offers to pfd_sch
  offer_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> offer_exists &&
      job_desc[TagAt+:8] == tag[offer_index] && (job_desc[InvalidAt] || !invalid[offer_index]))
  else
    $error(
        "%m: offered tag %02x, expected the oldest job not taken or aborted",
        $sampled(
            job_desc[TagAt+:8]
        )
    );

  offer_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) offer_exists |-> job_valid)
  else $error("%m: a job neither taken nor aborted is queued but none is offered");

  // status records
  record_of_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) status_tvalid |-> held[head] && retired[head])
  else $error("%m: status record of a job that has not retired");

  record_word0 :
  assert property (@(posedge clk) disable iff (!rst_n) status_tvalid && beat == 2'd0 |->
      status_tdata[15:0] == {4'd0, code[head], tag[head]})
  else
    $error(
        "%m: record word 0 %08x, expected tag %02x code %0d",
        $sampled(
            status_tdata
        ),
        $sampled(
            tag[head]
        ),
        $sampled(
            code[head]
        )
    );

  record_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_tvalid |-> status_tlast == (beat == 2'(RecordBeats - 1)))
  else $error("%m: tlast on record beat %0d", $sampled(beat));

  record_held :
  assert property (@(posedge clk) disable iff (!rst_n) status_tvalid && !status_tready |=> status_tvalid)
  else $error("%m: record withdrawn before it was taken");

  record_starts :
  assert property (@(posedge clk) disable iff (!rst_n) record_due |-> status_tvalid)
  else $error("%m: retired job at the head without a record");

  occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) count == jobs && record_sent == record_done)
  else $error("%m: count %0d, expected %0d", $sampled(count), $sampled(jobs));

  aborted_record_seen :
  cover property (@(posedge clk) disable iff (!rst_n) record_done && code[head] == CodeAborted);

endmodule

bind pfd_ctl_queue pfd_ctl_queue_props u_queue_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push_desc    (push_desc),
    .count        (count),
    .job_valid    (job_valid),
    .job_desc     (job_desc),
    .job_take     (job_take),
    .retire_valid (retire_valid),
    .retire_code  (retire_code),
    .abort_valid  (abort_valid),
    .abort_all    (abort_all),
    .abort_tag    (abort_tag),
    .status_tvalid(status_tvalid),
    .status_tready(status_tready),
    .status_tdata (status_tdata),
    .status_tlast (status_tlast),
    .record_sent  (record_sent)
);

module pfd_sch_slots_props (
    input logic         clk,
    input logic         rst_n,
    input logic         sch_job_take,
    input logic [116:0] ctl_job_desc,
    input logic         take_slot,
    input logic         est_take,
    input logic         est_take_slot,
    input logic         est_done,
    input logic [  1:0] est_slot_free,
    input logic         fft_rx_done,
    input logic         head_valid,
    input logic         head_ready,
    input logic         head_sslot,
    input logic         head_eslot,
    input logic         head_slot_release,
    input logic         head_finish,
    input logic [  3:0] finish_code,
    input logic         retire,
    input logic         sch_bind_valid,
    input logic         sch_bind_slot,
    input logic         sch_slot_release,
    input logic         sch_slot_release_slot,
    input logic         sch_retire_valid,
    input logic [  3:0] sch_retire_code
);

  localparam int Bound = 4;
  localparam int Taken = 16;
  localparam int PositionWidth = 2;
  localparam int InvalidAt = 116;
  localparam logic [3:0] CodeInvalid = 4'd2;

  // taken jobs in take order, and the bound ones among them, oldest first
  logic [        Taken-1:0] taken_invalid;
  logic [              4:0] taken_count;
  logic [        Bound-1:0] sslot;
  logic [        Bound-1:0] owns;
  logic [        Bound-1:0] eslot;
  logic [        Bound-1:0] est_reported;
  logic [        Bound-1:0] fft_reported;
  logic [        Bound-1:0] released;
  logic [        Bound-1:0] finished;
  logic [              3:0] code           [Bound];
  logic [              2:0] bound_count;
  logic [PositionWidth-1:0] est_position;
  logic [PositionWidth-1:0] fft_position;
  logic                     fft_any;
  logic [              2:0] fft_unreported;
  logic [              2:0] sample_live;
  logic [              1:0] owned;
  logic                     retire_bound;

  assign retire_bound = retire && !taken_invalid[0];

  always_comb begin
    fft_any = 1'b0;
    est_position = '0;
    fft_position = '0;
    fft_unreported = '0;
    sample_live = '0;
    owned = 2'b00;
    for (int position = Bound - 1; position >= 0; position--) begin
      if (3'(position) < bound_count && !est_reported[position]) begin
        est_position = PositionWidth'(position);
      end
      if (3'(position) < bound_count && !fft_reported[position]) begin
        fft_any = 1'b1;
        fft_position = PositionWidth'(position);
      end
    end
    for (int position = 0; position < Bound; position++) begin
      fft_unreported = fft_unreported + 3'(3'(position) < bound_count && !fft_reported[position]);
      sample_live = sample_live + 3'(3'(position) < bound_count && !released[position]);
      if (3'(position) < bound_count && owns[position]) begin
        owned[eslot[position]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_invalid <= '0;
      taken_count   <= '0;
      sslot         <= '0;
      owns          <= '0;
      eslot         <= '0;
      est_reported  <= '0;
      fft_reported  <= '0;
      released      <= '0;
      finished      <= '0;
      bound_count   <= '0;
      for (int position = 0; position < Bound; position++) begin
        code[position] <= '0;
      end
    end else begin
      logic [Taken-1:0] invalid_next;
      logic [      4:0] count_next;
      logic [Bound-1:0] sslot_next;
      logic [Bound-1:0] owns_next;
      logic [Bound-1:0] eslot_next;
      logic [Bound-1:0] est_next;
      logic [Bound-1:0] fft_next;
      logic [Bound-1:0] released_next;
      logic [Bound-1:0] finished_next;
      logic [      3:0] code_next     [Bound];
      logic [      2:0] bound_next;

      invalid_next  = taken_invalid;
      count_next    = taken_count;
      sslot_next    = sslot;
      owns_next     = owns;
      eslot_next    = eslot;
      est_next      = est_reported;
      fft_next      = fft_reported;
      released_next = released;
      finished_next = finished;
      code_next     = code;
      bound_next    = bound_count;

      if (est_take) begin
        owns_next[est_position]  = 1'b1;
        eslot_next[est_position] = est_take_slot;
      end
      if (est_done) begin
        est_next[est_position] = 1'b1;
      end
      if (fft_rx_done) begin
        fft_next[fft_position] = 1'b1;
      end
      if (head_slot_release) begin
        released_next[0] = 1'b1;
      end
      if (head_finish) begin
        finished_next[0] = 1'b1;
        code_next[0]     = finish_code;
      end
      if (retire) begin
        invalid_next = invalid_next >> 1;
        count_next   = count_next - 1'b1;
      end
      if (retire_bound) begin
        sslot_next    = sslot_next >> 1;
        owns_next     = owns_next >> 1;
        eslot_next    = eslot_next >> 1;
        est_next      = est_next >> 1;
        fft_next      = fft_next >> 1;
        released_next = released_next >> 1;
        finished_next = finished_next >> 1;
        for (int position = 0; position < Bound - 1; position++) begin
          code_next[position] = code_next[position+1];
        end
        bound_next = bound_next - 1'b1;
      end
      if (sch_job_take) begin
        invalid_next[count_next[3:0]] = ctl_job_desc[InvalidAt];
        count_next = count_next + 1'b1;
        if (!ctl_job_desc[InvalidAt]) begin
          sslot_next[PositionWidth'(bound_next)]    = take_slot;
          owns_next[PositionWidth'(bound_next)]     = 1'b0;
          est_next[PositionWidth'(bound_next)]      = 1'b0;
          fft_next[PositionWidth'(bound_next)]      = 1'b0;
          released_next[PositionWidth'(bound_next)] = 1'b0;
          finished_next[PositionWidth'(bound_next)] = 1'b0;
          bound_next                                = bound_next + 1'b1;
        end
      end

      taken_invalid <= invalid_next;
      taken_count   <= count_next;
      sslot         <= sslot_next;
      owns          <= owns_next;
      eslot         <= eslot_next;
      est_reported  <= est_next;
      fft_reported  <= fft_next;
      released      <= released_next;
      finished      <= finished_next;
      code          <= code_next;
      bound_count   <= bound_next;
    end
  end

  // what the pulses of the next cycle must carry
  logic       retire_was_invalid;
  logic [3:0] retire_was_code;
  logic       release_was_slot;
  logic       release_was_reported;
  logic       bind_was_slot;

  always_ff @(posedge clk) begin
    retire_was_invalid   <= taken_invalid[0];
    retire_was_code      <= code[0];
    release_was_slot     <= sslot[0];
    release_was_reported <= fft_reported[0];
    bind_was_slot        <= take_slot;
  end

  // environment, the sequencer finishes and releases only the ready head job, and it
  // releases once, no later than it finishes. pfd_fft reports only bound jobs.
  seq_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n) head_finish |->
      bound_count != '0 && head_ready && !finished[0] && (released[0] || head_slot_release))
  else $error("%m: head job finished twice, before its blocks or before its slot release");

  seq_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_slot_release |-> bound_count != '0 && head_ready && !released[0])
  else $error("%m: sample slot of the head job released twice or before its blocks");

  fft_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fft_rx_done |-> fft_any)
  else $error("%m: reception report without a bound job");

  // estimate slots
  estimate_slot_free_to_take :
  assert property (@(posedge clk) disable iff (!rst_n) est_take |-> !owned[est_take_slot])
  else $error("%m: estimate slot %0d taken while a live job owns it", $sampled(est_take_slot));

  estimate_slot_flags :
  assert property (@(posedge clk) disable iff (!rst_n) est_slot_free == ~owned)
  else $error("%m: free estimate slots %b, expected %b", $sampled(est_slot_free), $sampled(~owned));

  estimate_slot_of_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_count != '0 && owns[0] |-> head_eslot == eslot[0])
  else
    $error(
        "%m: head job reads estimate slot %0d, it owns %0d",
        $sampled(
            head_eslot
        ),
        $sampled(
            eslot[0]
        )
    );

  // sample slots
  sample_slot_announced :
  assert property (@(posedge clk) disable iff (!rst_n) sch_job_take && !ctl_job_desc[InvalidAt] |=>
      sch_bind_valid && sch_bind_slot == bind_was_slot)
  else $error("%m: bound job not announced with its slot");

  sample_slot_release :
  assert property (@(posedge clk) disable iff (!rst_n) head_slot_release |=>
      sch_slot_release && sch_slot_release_slot == release_was_slot && release_was_reported)
  else $error("%m: sample slot release of the wrong slot or before the report");

  sample_slot_release_source :
  assert property (@(posedge clk) disable iff (!rst_n) sch_slot_release |-> $past(
      head_slot_release
  ))
  else $error("%m: sample slot released without a release of the head job");

  sample_slot_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) bound_count != '0 |-> head_sslot == sslot[0])
  else
    $error(
        "%m: head job names sample slot %0d, it was given %0d",
        $sampled(
            head_sslot
        ),
        $sampled(
            sslot[0]
        )
    );

  announce_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bind_valid |-> fft_unreported <= 3'd2 && sample_live <= 3'd4)
  else
    $error(
        "%m: announced with %0d unreported and %0d live jobs",
        $sampled(
            fft_unreported
        ),
        $sampled(
            sample_live
        )
    );

  // retirement
  retire_without_delay :
  assert property (@(posedge clk) disable iff (!rst_n) retire == (taken_count != '0 &&
      (taken_invalid[0] || (bound_count != '0 && finished[0]))))
  else $error("%m: retirement %0d with %0d taken jobs", $sampled(retire), $sampled(taken_count));

  retire_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) retire |=> sch_retire_valid &&
      sch_retire_code == (retire_was_invalid ? CodeInvalid : retire_was_code))
  else $error("%m: retirement pulse missing or with code %0d", $sampled(sch_retire_code));

  retire_pulse_source :
  assert property (@(posedge clk) disable iff (!rst_n) sch_retire_valid |-> $past(retire))
  else $error("%m: retirement pulse without a retirement");

  bound_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid == (bound_count != '0) && bound_count <= 3'(Bound))
  else
    $error("%m: head_valid %0d with %0d bound jobs", $sampled(head_valid), $sampled(bound_count));

  estimate_slot_shared_seen :
  cover property (@(posedge clk) disable iff (!rst_n) est_take && owned != 2'b00);

endmodule

bind pfd_sch pfd_sch_slots_props u_slots_props (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sch_job_take         (sch_job_take),
    .ctl_job_desc         (ctl_job_desc),
    .take_slot            (u_jobs.take_slot),
    .est_take             (est_take),
    .est_take_slot        (est_take_slot),
    .est_done             (est_done),
    .est_slot_free        (est_slot_free),
    .fft_rx_done          (fft_rx_done),
    .head_valid           (head_valid),
    .head_ready           (head_ready),
    .head_sslot           (head_sslot),
    .head_eslot           (head_eslot),
    .head_slot_release    (head_slot_release),
    .head_finish          (head_finish),
    .finish_code          (finish_code),
    .retire               (u_jobs.retire),
    .sch_bind_valid       (sch_bind_valid),
    .sch_bind_slot        (sch_bind_slot),
    .sch_slot_release     (sch_slot_release),
    .sch_slot_release_slot(sch_slot_release_slot),
    .sch_retire_valid     (sch_retire_valid),
    .sch_retire_code      (sch_retire_code)
);
