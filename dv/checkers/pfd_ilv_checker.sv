module pfd_ilv_build_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       cancel,
    input logic       dir,
    input logic       read_phase,
    input logic       req_en,
    input logic       req_we,
    input logic [7:0] req_addr,
    input logic       merge_write,
    input logic       merge_read,
    input logic       merge_same,
    input logic [6:0] merge_word
);

  // destination words written since the build started, and the last write
  logic [127:0] written;
  logic         write_d1;
  logic [  7:0] write_addr_d1;
  logic         last_valid;
  logic [  7:0] last_addr;

  wire  [  7:0] merge_addr = {!dir, merge_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written    <= '0;
      write_d1   <= 1'b0;
      last_valid <= 1'b0;
    end else begin
      write_d1      <= req_en && req_we;
      write_addr_d1 <= req_addr;
      if (start || cancel) begin
        written    <= '0;
        last_valid <= 1'b0;
      end else if (req_en && req_we) begin
        written[req_addr[6:0]] <= 1'b1;
        last_valid <= 1'b1;
        last_addr  <= req_addr;
      end
    end
  end

  // the entry's read reached the macro two cycles before its merge
  read_without_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && merge_read |->
      !(write_d1 && write_addr_d1 == merge_addr) && !(req_en && req_we && req_addr == merge_addr))
  else $error("%m: word %0d read with a write to it in flight", $sampled(merge_addr));

  read_only_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && merge_read |-> written[merge_word])
  else $error("%m: word %0d read before the build wrote it", $sampled(merge_addr));

  forward_from_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && merge_same |-> last_valid && last_addr == merge_addr)
  else $error("%m: word %0d forwarded from another word", $sampled(merge_addr));

  first_touch_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && !merge_read && !merge_same |-> !written[merge_word])
  else $error("%m: word %0d merged into zeros after a write", $sampled(merge_addr));

  one_access_per_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_en |-> (req_we == read_phase))
  else $error("%m: port access out of its phase");

endmodule

module pfd_ilv_bank_checker (
    input logic clk,
    input logic rst_n,
    input logic own_build,
    input logic own_load,
    input logic own_stream
);

  one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(own_build) + 32'(own_load) + 32'(own_stream) <= 1)
  else $error("%m: two clients on one bank port");

endmodule

module pfd_ilv_stream_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       take,
    input logic       ready,
    input logic       fill_valid,
    input logic       pop,
    input logic [1:0] count,
    input logic       pending,
    input logic [7:0] left
);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      start |-> count == 2'd0 && !pending && left == 8'd0)
  else $error("%m: walk started over an unfinished one");

  take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready)
  else $error("%m: entry taken with no word held");

  flush_ends_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(flush) |-> count == 2'd0 && !pending && left == 8'd0)
  else $error("%m: walk still open after a flush");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      fill_valid |-> count < 2'd2 || pop)
  else $error("%m: word returned with two words held");

endmodule

module pfd_ilv_perm_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_valid,
    input logic        cfg_kind,
    input logic        wr_valid,
    input logic [10:0] waddr,
    input logic        build_start,
    input logic        build_active,
    input logic [ 3:0] build_bank,
    input logic        load_flush,
    input logic [ 3:0] load_flush_bank
);

  // a load word is pending from its sixteenth entry until the cycle it is written
  logic        kind;
  logic [11:0] entries;
  logic        word_done_d1;

  wire         in_table = entries < (kind ? 12'd1024 : 12'd2048);
  wire         word_done = wr_valid && waddr[3:0] == 4'hf && in_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind         <= 1'b0;
      entries      <= '0;
      word_done_d1 <= 1'b0;
    end else begin
      if (cfg_valid) begin
        kind    <= cfg_kind;
        entries <= '0;
      end else if (wr_valid && entries != 12'hfff) begin
        entries <= entries + 12'd1;
      end
      word_done_d1 <= word_done;
    end
  end

  build_waits_for_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_start |-> !word_done && !word_done_d1)
  else $error("%m: build started with a load word pending");

  load_word_written :
  assert property (@(posedge clk) disable iff (!rst_n) word_done |=> load_flush)
  else $error("%m: load word not written in the cycle after its last entry");

  load_outside_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_flush && build_active |-> load_flush_bank != build_bank)
  else $error("%m: load write to bank %0d under build", $sampled(build_bank));

endmodule

module pfd_ilv_invalid_bank_checker #(
    parameter int DELAY  = 3,
    parameter int DATA_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              start,
    input logic [       3:0] start_bank,
    input logic [      15:0] bank_valid,
    input logic              issue,
    input logic              perr,
    input logic              out_valid,
    input logic [DATA_W-1:0] out_data
);

  // reads of a run that started on an invalid bank, DELAY cycles to the output
  logic run_invalid;
  logic [DELAY-1:0] invalid_read;

  wire start_invalid = start && !bank_valid[start_bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_invalid  <= 1'b0;
      invalid_read <= '0;
    end else if (flush) begin
      run_invalid  <= 1'b0;
      invalid_read <= '0;
    end else begin
      if (start) begin
        run_invalid <= !bank_valid[start_bank];
      end
      invalid_read <= {invalid_read[DELAY-2:0], issue && run_invalid};
    end
  end

  invalid_start_reported :
  assert property (@(posedge clk) disable iff (!rst_n || flush) start_invalid |=> perr)
  else $error("%m: start on an invalid bank without a parity error");

  invalid_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      invalid_read[DELAY-1] |-> out_valid && out_data == '0)
  else $error("%m: values from an invalid bank");

endmodule

module pfd_ilv_lane_flush_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [1:0] buffer0,
    input logic [1:0] buffer1,
    input logic       run,
    input logic [3:0] out_count,
    input logic       in_flight
);

  // the queue drains within the flush, and nothing of the job is left
  flush_empties_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(flush) |-> buffer0 == 2'd0 && buffer1 == 2'd0 && !run && out_count == 4'd0 && !in_flight)
  else $error("%m: lane not empty after a flush");

endmodule

module pfd_ilv_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sch_flush,
    input logic        flush,
    input logic        assign_valid,
    input logic        assign_ready,
    input logic        assign_lane,
    input logic [ 1:0] dec_valid,
    input logic        gather_start,
    input logic        gather_valid,
    input logic        gather_busy,
    input logic [ 3:0] soft_busy,
    input logic [ 1:0] lane_start,
    input logic [ 7:0] lane_start_bank,
    input logic        gather_fwd_start,
    input logic [ 3:0] gather_start_bank,
    input logic [15:0] bank_valid,
    input logic        perr
);

  // a flushed lane or gather is quiet until it is given new work
  logic [1:0] lane_flushed_q;
  logic       gather_flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_flushed_q   <= 2'b00;
      gather_flushed_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (flush) lane_flushed_q[lane] <= 1'b1;
        else if (assign_valid && assign_ready && assign_lane == lane) lane_flushed_q[lane] <= 1'b0;
      end
      if (flush) gather_flushed_q <= 1'b1;
      else if (gather_start) gather_flushed_q <= 1'b0;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_flush
    lane_quiet_after_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush || lane_flushed_q[lane] |-> !dec_valid[lane])
    else $error("%m: lane %0d step after a flush before a new assignment", lane);
  end

  gather_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush || gather_flushed_q |-> !gather_valid)
  else $error("%m: gather beat after a flush before a new gather start");

  no_assignment_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !assign_ready)
  else $error("%m: assignment ready during a flush");

  flush_ends_gather :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(flush) |-> !gather_busy && soft_busy == 4'd0)
  else $error("%m: gather still holds a buffer after a flush");

  // a read of an invalid bank always reaches ilv_perr, two cycles after its start
  wire invalid_start = (lane_start[0] && !bank_valid[lane_start_bank[3:0]])
      || (lane_start[1] && !bank_valid[lane_start_bank[7:4]])
      || (gather_fwd_start && !bank_valid[gather_start_bank]);

  invalid_bank_perr :
  assert property (@(posedge clk) disable iff (!rst_n || sch_flush || flush)
      invalid_start |-> ##2 perr)
  else $error("%m: lane or gather on an invalid bank without ilv_perr");

endmodule

bind pfd_ilv_build pfd_ilv_build_checker u_build_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .cancel     (cancel),
    .dir        (dir_q),
    .read_phase (read_phase_q),
    .req_en     (req_en_q),
    .req_we     (req_we_q),
    .req_addr   (req_addr_q),
    .merge_write(e3_write_q),
    .merge_read (e3_read_q),
    .merge_same (e3_same_q),
    .merge_word (e3_word_q)
);

bind pfd_ilv_bank pfd_ilv_bank_checker u_bank_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .own_build (own_build),
    .own_load  (own_load),
    .own_stream(own_stream)
);

bind pfd_ilv_stream pfd_ilv_stream_checker u_stream_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .start     (start),
    .take      (take),
    .ready     (ready),
    .fill_valid(fill_valid),
    .pop       (pop),
    .count     (count_q),
    .pending   (pending_q),
    .left      (left_q)
);

bind pfd_ilv_perm pfd_ilv_perm_checker u_perm_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_valid      (ctl_perm_cfg_valid),
    .cfg_kind       (ctl_perm_kind),
    .wr_valid       (ctl_perm_wr_valid),
    .waddr          (ctl_perm_waddr),
    .build_start    (start_commit || start_rebuild),
    .build_active   (build_active),
    .build_bank     (build_bank),
    .load_flush     (load_flush_q),
    .load_flush_bank(load_flush_bank_q)
);

bind pfd_ilv_lane pfd_ilv_invalid_bank_checker #(
    .DELAY (3),
    .DATA_W(16)
) u_lane_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush_q),
    .start     (start),
    .start_bank(start_bank),
    .bank_valid(bank_valid),
    .issue     (issue),
    .perr      (perr),
    .out_valid (d3_valid_q),
    .out_data  (metrics)
);

bind pfd_ilv_gather pfd_ilv_invalid_bank_checker #(
    .DELAY (4),
    .DATA_W(64)
) u_gather_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush_q),
    .start     (fwd_start),
    .start_bank(fwd_start_bank),
    .bank_valid(bank_valid),
    .issue     (take),
    .perr      (perr),
    .out_valid (gather_valid),
    .out_data  (gather_data)
);

bind pfd_ilv_lane pfd_ilv_lane_flush_checker u_lane_flush_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush_q),
    .buffer0  (state_q[0]),
    .buffer1  (state_q[1]),
    .run      (run_q),
    .out_count(out_count),
    .in_flight(d1_valid_q || d2_valid_q || d3_valid_q)
);

bind pfd_ilv pfd_ilv_checker u_ilv_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_flush        (sch_flush),
    .flush            (flush_q),
    .assign_valid     (sch_assign_valid),
    .assign_ready     (ilv_assign_ready),
    .assign_lane      (sch_assign_lane),
    .dec_valid        (ilv_dec_valid),
    .gather_start     (sch_gather_start),
    .gather_valid     (ilv_gather_valid),
    .gather_busy      (gather_busy),
    .soft_busy        (gather_soft_busy),
    .lane_start       (lane_start),
    .lane_start_bank  (lane_start_bank),
    .gather_fwd_start (gather_fwd_start),
    .gather_start_bank(gather_fwd_start_bank),
    .bank_valid       (ilv_perm_valid),
    .perr             (ilv_perr)
);
