module pfd_dec_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sch_flush,
    input logic        flush,
    input logic [ 1:0] ilv_dec_valid,
    input logic [ 1:0] ilv_dec_ready,
    input logic [31:0] ilv_dec_data,
    input logic [ 1:0] ilv_dec_first,
    input logic [ 1:0] ilv_dec_last,
    input logic [ 5:0] ilv_dec_user,
    input logic [ 1:0] ilv_dec_mode,
    input logic        ctl_trellis_wr_valid,
    input logic        ctl_trellis_table,
    input logic [ 1:0] dec_ext_valid,
    input logic [19:0] dec_ext_step,
    input logic [31:0] dec_ext_data,
    input logic [ 1:0] dec_done_valid,
    input logic [ 1:0] sch_rel_valid,
    input logic [ 1:0] sch_rel_send,
    input logic        sch_dec_drop,
    input logic        dec_bits_idle,
    input logic        dec_bits_valid,
    input logic [ 1:0] lane0_buffer0,
    input logic [ 1:0] lane0_buffer1,
    input logic [ 1:0] lane1_buffer0,
    input logic [ 1:0] lane1_buffer1,
    input logic [ 1:0] read_enable,
    input logic [ 1:0] read_buffer,
    input logic [ 1:0] waiting0,
    input logic [ 1:0] waiting1,
    input logic [ 1:0] lane_idle,
    input logic [ 1:0] lane_mode,
    input logic [ 1:0] table_fail,
    input logic        bits_pending,
    input logic        bits_fifo_ready,
    input logic        m_axis_bits_tvalid,
    input logic        m_axis_bits_tready,
    input logic [31:0] m_axis_bits_tdata,
    input logic        m_axis_bits_tlast
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // stimulus: a step offered is held until taken
    input_held :
    assert property (!sch_flush && !flush && ilv_dec_valid[lane] && !ilv_dec_ready[lane] |=>
        ilv_dec_valid[lane] && $stable(
        {ilv_dec_data[16*lane+:16], ilv_dec_first[lane], ilv_dec_last[lane],
                 ilv_dec_user[3*lane+:3], ilv_dec_mode[lane]}
    ))
    else $error("lane %0d: input step changed while stalled", lane);

    extrinsic_known :
    assert property (dec_ext_valid[lane] |-> !$isunknown(
        {dec_ext_step[10*lane+:10], dec_ext_data[16*lane+:16]}
    ))
    else $error("lane %0d: unknown extrinsic beat", lane);

    // extrinsic values are saturated symmetrically
    extrinsic_symmetric :
    assert property (dec_ext_valid[lane] |-> dec_ext_data[16*lane+:8] != 8'h80 &&
        dec_ext_data[16*lane+8+:8] != 8'h80)
    else $error("lane %0d: extrinsic value of -128", lane);
  end

  // flush: the packer is idle, and a flushed lane is quiet until it takes a new step
  flush_packer_idle :
  assert property (sch_flush || flush |-> dec_bits_idle)
  else $error("flush while a packet is pending or on m_axis_bits");

  flush_frees_buffers :
  assert property ($fell(flush) |->
      {lane1_buffer1, lane1_buffer0, lane0_buffer1, lane0_buffer0} == 8'd0 &&
      waiting0 == 2'd0 && waiting1 == 2'd0)
  else $error("a hard-decision buffer is still taken after a flush");

  logic [1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= 2'b00;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (flush) flushed_q[lane] <= 1'b1;
        else if (ilv_dec_valid[lane] && ilv_dec_ready[lane]) flushed_q[lane] <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_flush
    quiet_after_flush :
    assert property (flush || flushed_q[lane] |-> !dec_ext_valid[lane] && !dec_done_valid[lane])
    else $error("lane %0d: output after a flush before a new step was taken", lane);

    no_step_taken_in_flush :
    assert property (flush |-> !ilv_dec_ready[lane])
    else $error("lane %0d: ready during a flush", lane);
  end

  // a decision needs a decoded block that waits for it
  decision_lane0_waits :
  assert property (sch_rel_valid[0] |-> waiting0 != 2'd0)
  else $error("decision on lane 0 without a decoded block");

  decision_lane1_waits :
  assert property (sch_rel_valid[1] |-> waiting1 != 2'd0)
  else $error("decision on lane 1 without a decoded block");

  // stimulus: no table write under a lane that decodes with it
  table_not_in_use :
  assert property (ctl_trellis_wr_valid |->
      (lane_idle[0] || lane_mode[0] != ctl_trellis_table) &&
      (lane_idle[1] || lane_mode[1] != ctl_trellis_table))
  else $error("trellis table %0d written while a lane uses it", ctl_trellis_table);

  tables_fit :
  assert property (table_fail == 2'b00)
  else $error("a trellis table has a state with more than eight predecessor states");

  // the packet FIFO always has room for the word in flight
  packet_fifo_room :
  assert property (bits_pending |-> bits_fifo_ready)
  else $error("packet word without room in the FIFO");

  packet_held :
  assert property (m_axis_bits_tvalid && !m_axis_bits_tready |=> m_axis_bits_tvalid && $stable(
      {m_axis_bits_tdata, m_axis_bits_tlast}
  ))
  else $error("m_axis_bits beat changed while stalled");

  beat_is_handshake :
  assert property (dec_bits_valid == m_axis_bits_tvalid)
  else $error("dec_bits_valid differs from m_axis_bits_tvalid");

  // packet drop
  localparam logic [1:0] Sending = 2'd3;

  logic packet_open_q;
  logic dropped_q;
  wire packet_open = packet_open_q || m_axis_bits_tvalid;
  wire packet_end = m_axis_bits_tvalid && m_axis_bits_tready && m_axis_bits_tlast;
  wire release_send = |(sch_rel_valid & sch_rel_send);
  wire [7:0] buffer_states = {lane1_buffer1, lane1_buffer0, lane0_buffer1, lane0_buffer0};
  wire [2:0] sending = 3'(lane0_buffer0 == Sending) + 3'(lane0_buffer1 == Sending) +
      3'(lane1_buffer0 == Sending) + 3'(lane1_buffer1 == Sending);

  // a packet is open from its header's first valid cycle to its last word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      packet_open_q <= packet_open && !packet_end;
      if (sch_dec_drop) dropped_q <= 1'b1;
      else if (release_send) dropped_q <= 1'b0;
    end
  end

  no_packet_after_drop :
  assert property (m_axis_bits_tvalid && !packet_open_q |-> !dropped_q)
  else $error("a packet starts on m_axis_bits after a drop with no release since");

  drop_keeps_open_packet :
  assert property (sch_dec_drop && packet_open && !packet_end |=> !dec_bits_idle)
  else $error("the packet on m_axis_bits is not completed after a drop");

  drop_idle_at_once :
  assert property (sch_dec_drop && !packet_open |=> dec_bits_idle && sending == 3'd0)
  else $error("idle low or a buffer still sending after a drop with no packet on the port");

  drop_idle_after_packet :
  assert property ((dropped_q || sch_dec_drop) && packet_end && !release_send |=> dec_bits_idle)
  else $error("idle low after the last packet left following a drop");

  idle_sends_nothing :
  assert property (dec_bits_idle |-> sending == 3'd0)
  else $error("dec_bits_idle high with %0d buffers still sending", sending);

  drop_frees_buffers :
  assert property (sch_dec_drop |=> sending <= 3'd1)
  else $error("%0d buffers still sending after a drop", sending);

  for (genvar lane = 0; lane < 2; lane++) begin : g_read
    read_sending_buffer :
    assert property (read_enable[lane] |-> buffer_states[4*lane+2*read_buffer[lane]+:2] == Sending)
    else
      $error(
          "lane %0d: packet read from buffer %0d, which is not sending", lane, read_buffer[lane]
      );
  end

endmodule

module pfd_dec_lane_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_ready,
    input logic       in_first,
    input logic       in_last,
    input logic       block_start,
    input logic       accept,
    input logic       in_busy_q,
    input logic [4:0] in_window_q,
    input logic [4:0] phase,
    input logic       period_input,
    input logic       tick,
    input logic       fire
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); block_starts_on_first :
  assert property (block_start |-> in_first)
  else $error("%m: a block started on a step without the first flag");

  first_only_at_start :
  assert property (accept && in_first |-> block_start)
  else $error("%m: first flag inside a block");

  last_on_step_1023 :
  assert property (accept |-> in_last == (in_busy_q && in_window_q == 5'd31 && phase == 5'd31))
  else $error("%m: last flag not on step 1023");

  ready_only_in_input_periods :
  assert property (in_ready |-> period_input)
  else $error("%m: ready outside an input period");

  stall_only_for_input :
  assert property (!tick && period_input |-> !in_valid)
  else $error("%m: schedule stalled with a step offered");

  fire_on_tick :
  assert property (fire |-> tick)
  else $error("%m: output step without a tick");

endmodule

module pfd_dec_acs_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] candidate_valid,
    input logic [127:0] select
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // exactly one winner per state that has a candidate, none otherwise
  for (genvar state = 0; state < 16; state++) begin : g_state
    winner_one_hot :
    assert property (!$isunknown(
        select[8*state+:8]
    ) |-> (candidate_valid[8*state+:8] == 8'd0 ? select[8*state+:8] == 8'd0 : $onehot(
        select[8*state+:8]
    )))
    else
      $error(
          "%m: state %0d selects %b of %b", state, select[8*state+:8], candidate_valid[8*state+:8]
      );

    winner_valid :
    assert property ((select[8*state+:8] & ~candidate_valid[8*state+:8]) == 8'd0)
    else $error("%m: state %0d selects an invalid candidate", state);
  end

endmodule

bind pfd_dec pfd_dec_checker u_dec_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_flush           (sch_flush),
    .flush               (flush_q),
    .ilv_dec_valid       (ilv_dec_valid),
    .ilv_dec_ready       (ilv_dec_ready),
    .ilv_dec_data        (ilv_dec_data),
    .ilv_dec_first       (ilv_dec_first),
    .ilv_dec_last        (ilv_dec_last),
    .ilv_dec_user        (ilv_dec_user),
    .ilv_dec_mode        (ilv_dec_mode),
    .ctl_trellis_wr_valid(ctl_trellis_wr_valid),
    .ctl_trellis_table   (ctl_trellis_table),
    .dec_ext_valid       (dec_ext_valid),
    .dec_ext_step        (dec_ext_step),
    .dec_ext_data        (dec_ext_data),
    .dec_done_valid      (dec_done_valid),
    .sch_rel_valid       (sch_rel_valid),
    .sch_rel_send        (sch_rel_send),
    .sch_dec_drop        (sch_dec_drop),
    .dec_bits_idle       (dec_bits_idle),
    .dec_bits_valid      (dec_bits_valid),
    .lane0_buffer0       (g_lane[0].u_hd.state_q[0]),
    .lane0_buffer1       (g_lane[0].u_hd.state_q[1]),
    .lane1_buffer0       (g_lane[1].u_hd.state_q[0]),
    .lane1_buffer1       (g_lane[1].u_hd.state_q[1]),
    .read_enable         (rd_en),
    .read_buffer         (rd_buffer),
    .waiting0            (g_lane[0].u_hd.waiting_q),
    .waiting1            (g_lane[1].u_hd.waiting_q),
    .lane_idle           ({g_lane[1].idle, g_lane[0].idle}),
    .lane_mode           ({g_lane[1].mode, g_lane[0].mode}),
    .table_fail          (table_fail),
    .bits_pending        (u_bits.pending_q),
    .bits_fifo_ready     (u_bits.fifo_in_ready),
    .m_axis_bits_tvalid  (m_axis_bits_tvalid),
    .m_axis_bits_tready  (m_axis_bits_tready),
    .m_axis_bits_tdata   (m_axis_bits_tdata),
    .m_axis_bits_tlast   (m_axis_bits_tlast)
);

bind pfd_dec_lane pfd_dec_lane_checker u_lane_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (step_offered),
    .in_ready    (in_ready),
    .in_first    (in_first),
    .in_last     (in_last),
    .block_start (block_start),
    .accept      (accept),
    .in_busy_q   (in_busy_q),
    .in_window_q (in_window_q),
    .phase       (phase),
    .period_input(period_input),
    .tick        (tick),
    .fire        (fire)
);

bind pfd_dec_lane pfd_dec_acs_checker u_forward_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .candidate_valid(pred_valid),
    .select         (u_forward_acs.select)
);

bind pfd_dec_lane pfd_dec_acs_checker u_train_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .candidate_valid(branch_valid),
    .select         (u_train_acs.select)
);

bind pfd_dec_lane pfd_dec_acs_checker u_output_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .candidate_valid(branch_valid),
    .select         (u_output_acs.select)
);
