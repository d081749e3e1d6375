module pfd_slv_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       sch_pass_valid,
    input logic       sch_pass_last,
    input logic [9:0] sch_pass_pos,
    input logic       slv_out_valid,
    input logic [9:0] slv_out_pos,
    input logic [2:0] slv_out_clamps,
    input logic       slv_q0_valid,
    input logic [1:0] strobe,
    input logic [1:0] gain_valid,
    input logic [3:0] gain_pair
);

  `include "pfd_defs.vh"

known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sch_pass_valid, slv_out_valid, slv_q0_valid}
  ))
  else $error("%m: unknown valid");

  // the lanes take every other beat, so beats must be two cycles apart
  input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pass_valid |=> !sch_pass_valid)
  else $error("%m: beats in consecutive cycles");

  output_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    sch_pass_valid |-> ##PFD_SLV_LATENCY slv_out_valid)
  else $error("%m: no output %0d cycles after a beat", PFD_SLV_LATENCY);

  output_from_input :
  assert property (@(posedge clk) disable iff (!rst_n) slv_out_valid |-> $past(
      sch_pass_valid, PFD_SLV_LATENCY
  ))
  else $error("%m: output without a beat %0d cycles before", PFD_SLV_LATENCY);

  output_position :
  assert property (@(posedge clk) disable iff (!rst_n) slv_out_valid |-> slv_out_pos == $past(
      sch_pass_pos, PFD_SLV_LATENCY
  ))
  else $error("%m: output position differs from its beat");

  gains_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    sch_pass_valid && sch_pass_last |-> ##PFD_SLV_LATENCY slv_q0_valid)
  else $error("%m: no gains %0d cycles after the last beat", PFD_SLV_LATENCY);

  gains_from_last :
  assert property (@(posedge clk) disable iff (!rst_n) slv_q0_valid |-> $past(
      sch_pass_valid && sch_pass_last, PFD_SLV_LATENCY
  ))
  else $error("%m: gains without a last beat");

  // from the cycle after the flush takes hold, no output until a new beat is taken
  logic quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= 1'b0;
    else if (flush) quiet <= 1'b1;
    else if (sch_pass_valid) quiet <= 1'b0;
  end

  quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !slv_out_valid && !slv_q0_valid)
  else $error("%m: output after a flush before a new beat");

  lanes_empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> strobe == 2'b00 && gain_valid == 2'b00)
  else $error("%m: a lane still works after a flush");

  clamps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slv_out_valid |-> slv_out_clamps <= 3'd4)
  else $error("%m: more clamps than antennas");

  // invariants of the lane schedule
  one_lane_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(strobe[0] && strobe[1]))
  else $error("%m: both lanes finish in one cycle");

  one_lane_per_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(gain_valid[0] && gain_valid[1] && gain_pair[1:0] == gain_pair[3:2]))
  else $error("%m: both lanes deliver gains of one pair");

  lanes_finish_cover :
  cover property (@(posedge clk) disable iff (!rst_n) strobe[0] ##2 strobe[1]);

endmodule

bind pfd_slv pfd_slv_checker u_slv_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush_q),
    .sch_pass_valid(sch_pass_valid),
    .sch_pass_last (sch_pass_last),
    .sch_pass_pos  (sch_pass_pos),
    .slv_out_valid (slv_out_valid),
    .slv_out_pos   (slv_out_pos),
    .slv_out_clamps(slv_out_clamps),
    .slv_q0_valid  (slv_q0_valid),
    .strobe        (strobe),
    .gain_valid    (gain_valid),
    .gain_pair     (gain_pair)
);
