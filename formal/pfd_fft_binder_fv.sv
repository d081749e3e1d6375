module pfd_fft_binder_fv (
    input logic clk,
    input logic rst_n,
    input logic bind_valid,
    input logic bind_slot,
    input logic [15:0] bind_block,
    input logic [3:0] bind_mask,
    input logic [7:0] bind_prefix,
    input logic release_valid,
    input logic release_slot,
    input logic stop_valid,
    input logic stop_slot,
    input logic [3:0] done,
    input logic [7:0] done_code,
    input logic [63:0] done_peak,
    input logic [3:0] capture_beat,
    input logic [3:0] start_wait
);

  `include "pfd_defs.vh"

  localparam int Ports = PFD_NA;
  localparam int ReportLatency = 3;
  localparam logic [1:0] CodeMalformed = 2'd1;
  localparam logic [1:0] CodeMissing = 2'd2;

  // the first step is in reset, later resets may come at any step
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  always @* begin
    if (first_step) begin
      assume (!rst_n);
    end
  end

  // unit under proof
  logic [            Ports-1:0] job_valid;
  logic [Ports*PFD_BLOCK_W-1:0] job_block;
  logic [          Ports*8-1:0] job_prefix;
  logic [            Ports-1:0] job_slot;
  logic [            Ports-1:0] job_slot_free;
  logic [            Ports-1:0] job_stop;
  logic                         rx_done;
  logic                         rx_slot;
  logic [                  3:0] rx_code;
  logic [                  3:0] rx_shift;
  logic [                  1:0] rx_beat;

  pfd_fft_binder u_dut (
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
      .done_peak    (done_peak),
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
      .rx_shift     (rx_shift),
      .rx_beat      (rx_beat)
  );

  // reference list of live jobs, from announcement to slot release, oldest first
  localparam int Live = 4;
  localparam int PositionWidth = 2;

  logic [              2:0] live_count;
  logic [         Live-1:0] reported;
  logic [         Live-1:0] slot;
  logic [             15:0] block           [Live];
  logic [              7:0] prefix          [Live];
  logic [        Ports-1:0] finished        [Live];
  logic [        Ports-1:0] malformed       [Live];
  logic [        Ports-1:0] missing         [Live];
  logic [              1:0] report_wait;

  // reports leave in order, so the reported jobs are the oldest ones
  logic [              2:0] reported_count;
  logic [PositionWidth-1:0] report_position;
  logic                     report_due;
  logic [              3:0] code_expected;

  always @* begin
    reported_count = '0;
    for (int position = 0; position < Live; position++) begin
      reported_count = reported_count + 3'(3'(position) < live_count && reported[position]);
    end
  end

  assign report_position = PositionWidth'(reported_count);
  assign report_due = reported_count < live_count && finished[report_position] == {Ports{1'b1}};
  assign code_expected = |malformed[report_position] ? 4'(PFD_ST_MALFORMED) :
      |missing[report_position] ? 4'(PFD_ST_MISSING) : 4'(PFD_ST_OK);

  // a release frees the oldest reported job on that slot
  logic                     release_here;
  logic [PositionWidth-1:0] release_position;

  always @* begin
    release_here = 1'b0;
    release_position = '0;
    for (int position = Live - 1; position >= 0; position--) begin
      if (release_valid && 3'(position) < reported_count && slot[position] == release_slot) begin
        release_here = 1'b1;
        release_position = PositionWidth'(position);
      end
    end
  end

  // each port serves the oldest live job it has not finished, and may capture only into a slot that
  // no older live job holds
  logic [        Ports-1:0] serve_any;
  logic [PositionWidth-1:0] served        [Ports];
  logic [        Ports-1:0] free_expected;

  always @* begin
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
  end

  // a stop names the unreported job on its slot, the one announced in the same cycle included.
  // A stop in the cycle of the report of its slot's job has no effect at all, so it reaches neither
  // that job nor one announced on the slot in the same cycle or listed before the report.
  logic                     stop_dropped;
  logic                     stop_here;
  logic [PositionWidth-1:0] stop_position;
  logic                     stop_new;
  logic [              2:0] stop_matches;

  assign stop_dropped = stop_valid && rx_done && slot[report_position] == stop_slot;

  always @* begin
    stop_here = 1'b0;
    stop_position = '0;
    for (int position = 0; position < Live; position++) begin
      if (stop_valid && !stop_dropped && 3'(position) < live_count && !reported[position] &&
          slot[position] == stop_slot) begin
        stop_here = 1'b1;
        stop_position = PositionWidth'(position);
      end
    end
    stop_new = stop_valid && !stop_dropped && bind_valid && bind_slot == stop_slot;
    stop_matches = 3'(bind_valid && bind_slot == stop_slot);
    for (int position = 0; position < Live; position++) begin
      stop_matches = stop_matches + 3'(3'(position) < live_count && !reported[position] &&
          slot[position] == stop_slot);
    end
  end

  // pfd_sch keeps at most two announced jobs unreported and four with slots, and it releases a slot
  // only after a report on it. Its unreported jobs alternate between the slots, so a stop names
  // one job at most, unless it comes in the cycle of a report on its slot. A framer finishes,
  // captures and waits only for the job it serves.
  always @* begin
    if (rst_n) begin
      assume (!bind_valid || (live_count - reported_count <= 3'd1 &&
          (live_count < 3'(Live) || release_here)));
      assume (!release_valid || release_here);
      assume (!stop_valid || stop_dropped || stop_matches <= 3'd1);
      assume ((done & ~job_valid) == '0);
      assume ((capture_beat & ~job_valid) == '0);
      assume ((start_wait & ~job_valid) == '0);
    end
  end

  // next list after the results, the report, a release (younger jobs move up) and an announcement
  logic [      2:0] count_next;
  logic [ Live-1:0] reported_next;
  logic [ Live-1:0] slot_next;
  logic [     15:0] block_next    [Live];
  logic [      7:0] prefix_next   [Live];
  logic [Ports-1:0] finished_next [Live];
  logic [Ports-1:0] malformed_next[Live];
  logic [Ports-1:0] missing_next  [Live];

  always @* begin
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
    if (bind_valid) begin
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

  always @(posedge clk or negedge rst_n) begin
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

  // every port is offered the oldest job it has not finished, and its slot only when no older live
  // job holds it
  for (genvar port = 0; port < Ports; port++) begin : g_port
    always @* begin
      if (rst_n) begin
        oldest_job_served : assert (job_valid[port] == serve_any[port]);
        served_job_fields :
        assert (!job_valid[port] ||
            (job_block[port*PFD_BLOCK_W+:PFD_BLOCK_W] == block[served[port]] &&
             job_prefix[port*8+:8] == prefix[served[port]] && job_slot[port] == slot[served[port]]));
        slot_exclusive : assert (!(job_valid[port] && job_slot_free[port]) || free_expected[port]);
        slot_offered : assert (!job_valid[port] || job_slot_free[port] || !free_expected[port]);
      end
    end
  end

  // a stop reaches the ports that serve the job in its cycle, and none serves the job afterwards
  for (genvar port = 0; port < Ports; port++) begin : g_stop
    always @* begin
      if (rst_n) begin
        stop_to_server :
        assert (job_stop[port] == (stop_here && serve_any[port] && served[port] == stop_position));
        report_cycle_stop_dropped : assert (!stop_dropped || !job_stop[port]);
      end
    end
  end

  // beats and waiting start beats by the slot of the job served, two cycles late, and the rank
  // among the unreported jobs of the oldest job that had one. That job is still unreported when
  // its beat shows, counting the reports from the cycle of the beat on.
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

  always @* begin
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
  end

  always @(posedge clk or negedge rst_n) begin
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

  assign beat_reports = 3'(report_delay[1]) + 3'(report_delay[0]) + 3'(rx_done);

  always @* begin
    if (rst_n) begin
      beat_by_slot : assert (rx_beat == beat_slot_2);
      beat_before_report : assert (!beat_any_delay[1] || beat_reports <= 3'(beat_rank_2));
    end
  end

  // every announced job is reported once, in order, within the report latency of its last port
  always @* begin
    if (rst_n) begin
      report_of_complete_job : assert (!rx_done || report_due);
      report_fields :
      assert (!rx_done || (rx_slot == slot[report_position] && rx_code == code_expected));
      report_in_time : assert (report_wait < 2'(ReportLatency) || rx_done);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (rx_done && rx_code == 4'(PFD_ST_OK) && live_count == 3'd4);
      cover (release_here && release_position != '0);
      cover (rx_done && rx_code == 4'(PFD_ST_MISSING));
      cover (job_valid[0] && !job_slot_free[0] && reported[0]);
      cover (release_valid && bind_valid);
      cover (stop_here && stop_position == report_position && job_stop != '0);
      cover (stop_here && stop_position != report_position && job_stop == '0);
      cover (stop_new && !stop_here);
      cover (rx_beat == 2'b11);
      cover (beat_any_delay[1] && beat_rank_2 == 2'd1 && rx_done);
      cover (stop_dropped && bind_valid && bind_slot == stop_slot);
      cover (stop_dropped && stop_matches == 3'd2);
    end
  end

endmodule
