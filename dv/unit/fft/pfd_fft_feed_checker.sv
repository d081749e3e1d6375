module pfd_fft_feed_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic idle,
    input logic gather_valid,
    input logic gather_active,
    input logic slot_active,
    input logic engine_valid
);

  known_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, gather_valid}))
  else $error("%m: unknown start or gather valid");

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle)
  else $error("%m: forward start while the feed is busy");

  // gather beats start the cycle after the start pulse
  gather_in_transform :
  assert property (@(posedge clk) disable iff (!rst_n || flush) gather_valid |-> gather_active)
  else $error("%m: gather beat outside a soft-symbol transform");

  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_active && gather_active))
  else $error("%m: both sources active");

  slot_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || flush) slot_active |=> engine_valid)
  else $error("%m: gap in a sample slot transform");

endmodule

bind pfd_fft_feed pfd_fft_feed_checker u_feed_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .start        (start),
    .idle         (idle),
    .gather_valid (gather_valid),
    .gather_active(gather_active),
    .slot_active  (slot_active),
    .engine_valid (engine_valid)
);
