module pfd_ilv_banks_props (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_valid,
    input logic [ 3:0] cfg_bank,
    input logic        wr_valid,
    input logic        commit,
    input logic        perm_busy,
    input logic [ 3:0] load_bank,
    input logic [11:0] load_count,
    input logic [11:0] load_length,
    input logic [15:0] valid,
    input logic [15:0] fwd_bad,
    input logic [15:0] inv_bad,
    input logic        commit_start,
    input logic        commit_pending,
    input logic [ 3:0] commit_bank,
    input logic        build_start,
    input logic [ 3:0] build_start_bank,
    input logic        build_active,
    input logic        build_done,
    input logic        build_done_commit,
    input logic        build_done_ok,
    input logic        build_en,
    input logic [ 3:0] build_bank,
    input logic        load_flush,
    input logic [ 3:0] load_flush_bank,
    input logic        stream_req,
    input logic [ 3:0] stream_req_bank,
    input logic [15:0] bank_hold,
    input logic [ 3:0] start,
    input logic [15:0] start_bank,
    input logic [ 3:0] walking,
    input logic [ 3:0] holding,
    input logic [15:0] walk_bank,
    input logic [ 3:0] busy,
    input logic [15:0] busy_bank
);

  localparam int Streams = 4;

  logic [15:0] walked;
  logic [15:0] started;

  always_comb begin
    walked  = '0;
    started = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      if (walking[stream]) begin
        walked[walk_bank[stream*4+:4]] = 1'b1;
      end
      if (start[stream]) begin
        started[start_bank[stream*4+:4]] = 1'b1;
      end
    end
  end

  // a table load is open from its PERM_CTRL write, or from a PERM_COMMIT with the full count, until
  // a commit has built the bank, and a load of bank 0 is open after reset
  logic load_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open <= 1'b1;
    end else if (cfg_valid || (commit && load_count == load_length)) begin
      load_open <= 1'b1;
    end else if (build_done && build_done_commit && build_done_ok) begin
      load_open <= 1'b0;
    end
  end

  wire commit_building = (build_active || build_done) && build_done_commit;

  // neighbours of pfd_ilv_perm as the bank proof assumes them
  for (genvar stream = 0; stream < Streams; stream++) begin : g_stream
    stream_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) start[stream] |-> !walking[stream] && !holding[stream])
    else $error("%m: stream %0d started over a walk", stream);

    stream_start_not_held :
    assert property (@(posedge clk) disable iff (!rst_n) start[stream] |-> !bank_hold[start_bank[stream*4+:4]])
    else $error("%m: stream %0d started on held bank %0d", stream, $sampled(start_bank[stream*4+:4]));

    stream_start_not_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[stream] |-> !(load_open && !perm_busy && load_bank == start_bank[stream*4+:4]))
    else $error("%m: stream %0d started on bank %0d under a load", stream, $sampled(load_bank));

    stream_start_not_committing :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[stream] |-> !(commit_pending && commit_bank == start_bank[stream*4+:4]) &&
        !(commit_building && build_bank == start_bank[stream*4+:4]))
    else $error("%m: stream %0d started on bank %0d with its commit pending or building", stream,
                $sampled(start_bank[stream*4+:4]));

    stream_walk_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        walking[stream] |-> busy[stream] && busy_bank[stream*4+:4] == walk_bank[stream*4+:4])
    else $error("%m: stream %0d walks bank %0d while its reader does not show it busy", stream,
                $sampled(walk_bank[stream*4+:4]));
  end

  perm_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cfg_valid) + 32'(wr_valid) + 32'(commit) <= 1)
  else $error("%m: two table register writes in one cycle");

  perm_write_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid || wr_valid || commit |-> !perm_busy)
  else $error("%m: table register write while a commit is pending or building");

  perm_ctrl_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |-> !walked[cfg_bank] && !started[cfg_bank])
  else $error("%m: PERM_CTRL for bank %0d while a stream reads it", $sampled(cfg_bank));

  perm_load_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !walked[load_bank] && !started[load_bank])
  else $error("%m: table write for bank %0d while a stream reads it", $sampled(load_bank));

  // commit interlock
  build_start_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_start |-> !walked[build_start_bank] && !started[build_start_bank])
  else $error("%m: build started on bank %0d while a stream reads it", $sampled(build_start_bank));

  // a commit's build reads the forward direction, so it never starts on a damaged bank
  commit_start_undamaged :
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> !fwd_bad[commit_bank] && !inv_bad[commit_bank])
  else $error("%m: commit build started on damaged bank %0d", $sampled(commit_bank));

  damage_in_valid_bank :
  assert property (@(posedge clk) disable iff (!rst_n) ((fwd_bad | inv_bad) & ~valid) == '0)
  else $error("%m: damage marked on invalid banks %h", $sampled((fwd_bad | inv_bad) & ~valid));

  load_valid_full :
  assert property (@(posedge clk) disable iff (!rst_n) valid[load_bank] |-> load_count == load_length)
  else $error("%m: bank %0d valid with %0d entries loaded", $sampled(load_bank), $sampled(load_count));

  // a bank is written only while no stream walks it, so no read is displaced from its port
  bank_build_not_walked :
  assert property (@(posedge clk) disable iff (!rst_n) build_en |-> !walked[build_bank])
  else $error("%m: builder on bank %0d while a stream walks it", $sampled(build_bank));

  bank_load_not_walked :
  assert property (@(posedge clk) disable iff (!rst_n) load_flush |-> !walked[load_flush_bank])
  else $error("%m: load word written to bank %0d while a stream walks it", $sampled(load_flush_bank));

  bank_read_keeps_port :
  assert property (@(posedge clk) disable iff (!rst_n) stream_req |->
      !(build_en && build_bank == stream_req_bank) && !(load_flush && load_flush_bank == stream_req_bank))
  else $error("%m: stream read of bank %0d displaced from its port", $sampled(stream_req_bank));

endmodule

bind pfd_ilv_perm pfd_ilv_banks_props u_banks_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_valid        (ctl_perm_cfg_valid),
    .cfg_bank         (ctl_perm_bank),
    .wr_valid         (ctl_perm_wr_valid),
    .commit           (ctl_perm_commit),
    .perm_busy        (perm_busy),
    .load_bank        (load_bank_q),
    .load_count       (load_count_q),
    .load_length      (load_length),
    .valid            (valid_q),
    .fwd_bad          (fwd_bad_q),
    .inv_bad          (inv_bad_q),
    .commit_start     (start_commit),
    .commit_pending   (commit_pending_q),
    .commit_bank      (commit_bank_q),
    .build_start      (start_commit || start_rebuild),
    .build_start_bank (start_commit ? commit_bank_q : rebuild_bank),
    .build_active     (build_active),
    .build_done       (build_done),
    .build_done_commit(build_done_commit),
    .build_done_ok    (build_done_ok),
    .build_en         (build_en),
    .build_bank       (build_bank),
    .load_flush       (load_flush_q),
    .load_flush_bank  (load_flush_bank_q),
    .stream_req       (stream_req_q),
    .stream_req_bank  (stream_req_bank_q),
    .bank_hold        (bank_hold),
    .start            ({gather_start, gather_start, lane_start}),
    .start_bank       ({gather_start_bank, gather_start_bank, lane_start_bank}),
    .walking          ({
      g_stream[3].u_stream.left_q != 8'd0 || g_stream[3].u_stream.pending_q,
      g_stream[2].u_stream.left_q != 8'd0 || g_stream[2].u_stream.pending_q,
      g_stream[1].u_stream.left_q != 8'd0 || g_stream[1].u_stream.pending_q,
      g_stream[0].u_stream.left_q != 8'd0 || g_stream[0].u_stream.pending_q
    }),
    .holding          ({
      g_stream[3].u_stream.count_q != 2'd0,
      g_stream[2].u_stream.count_q != 2'd0,
      g_stream[1].u_stream.count_q != 2'd0,
      g_stream[0].u_stream.count_q != 2'd0
    }),
    .walk_bank        ({
      g_stream[3].u_stream.bank_q,
      g_stream[2].u_stream.bank_q,
      g_stream[1].u_stream.bank_q,
      g_stream[0].u_stream.bank_q
    }),
    .busy             ({gather_busy, gather_busy, lane_busy}),
    .busy_bank        ({gather_bank, gather_bank, lane_bank})
);
