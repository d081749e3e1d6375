module pfd_fft_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         fwd_flush,
    input logic         inv_flush,
    input logic [  3:0] tready,
    input logic [  3:0] tvalid,
    input logic [  3:0] tlast,
    input logic [127:0] tdata,
    input logic [ 99:0] tuser,
    input logic         fwd_start,
    input logic         fwd_idle,
    input logic         fwd_valid,
    input logic [  8:0] fwd_addr,
    input logic         fwd_last,
    input logic         inv_in_valid,
    input logic         inv_in_last,
    input logic [  8:0] inv_in_count,
    input logic         inv_valid,
    input logic [  8:0] inv_addr,
    input logic         inv_last,
    input logic [  1:0] inv_sat,
    input logic         rx_done,
    input logic [  3:0] rx_code
);

  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> tready == 4'd0 && !fwd_valid && !inv_valid
      && !rx_done)
  else $error("%m: ready or valid asserted in reset");

  // the sources hold a beat until it is taken
  genvar port;
  for (port = 0; port < 4; port++) begin : g_port
    held_until_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid[port] && !tready[port] |=> tvalid[port] && $stable(
        tdata[32*port+:32]
    ) && $stable(
        tuser[25*port+:25]
    ) && $stable(
        tlast[port]
    ))
    else $error("%m: antenna %0d beat changed before it was taken", port);
  end

  // both engines deliver a transform as 512 back-to-back beats
  forward_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || fwd_flush) fwd_valid && fwd_addr != 9'd511 |=>
      fwd_valid && fwd_addr == $past(
      fwd_addr
  ) + 9'd1)
  else $error("%m: forward output not contiguous");

  forward_last :
  assert property (@(posedge clk) disable iff (!rst_n || fwd_flush) fwd_valid |-> fwd_last == (fwd_addr == 9'd511))
  else $error("%m: fft_fwd_last off beat 511");

  inverse_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || inv_flush) inv_valid && inv_addr != 9'd511 |=>
      inv_valid && inv_addr == $past(
      inv_addr
  ) + 9'd1)
  else $error("%m: inverse output not contiguous");

  inverse_last :
  assert property (@(posedge clk) disable iff (!rst_n || inv_flush) inv_valid |-> inv_last == (inv_addr == 9'd511))
  else $error("%m: fft_inv_last off beat 511");

  inverse_input_last :
  assert property (@(posedge clk) disable iff (!rst_n || inv_flush)
      inv_in_valid |-> inv_in_last == (inv_in_count == 9'd511))
  else $error("%m: sch_inv_last does not mark beat 511");

  saturation_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n || inv_flush) inv_sat != 2'd0 |-> inv_valid)
  else $error("%m: saturation flag without an output beat");

  // from the cycle after a flush takes hold, an engine drives no beat until it gets new input
  logic fwd_quiet;
  logic inv_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_quiet <= 1'b0;
      inv_quiet <= 1'b0;
    end else begin
      if (fwd_flush) fwd_quiet <= 1'b1;
      else if (fwd_start && fwd_idle) fwd_quiet <= 1'b0;
      if (inv_flush) inv_quiet <= 1'b1;
      else if (inv_in_valid) inv_quiet <= 1'b0;
    end
  end

  forward_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_quiet |-> !fwd_valid)
  else $error("%m: forward output after a flush before a new start");

  inverse_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) inv_quiet |-> !inv_valid && inv_sat == 2'd0)
  else $error("%m: inverse output after a flush before new input");

  // a start is never taken while the copy is high
  forward_idle_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_flush |-> !fwd_idle)
  else $error("%m: forward engine idle during a flush");

  flush_seen :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(fwd_flush) ##[1:$] fwd_valid);

  receive_codes :
  assert property (@(posedge clk) disable iff (!rst_n) rx_done |-> rx_code inside {4'd0, 4'd4, 4'd5})
  else $error("%m: receive code %0d", $sampled(rx_code));

endmodule

bind pfd_fft pfd_fft_checker u_fft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .fwd_flush   (fwd_flush_q),
    .inv_flush   (inv_flush_q),
    .tready      (port_tready),
    .tvalid      (port_tvalid),
    .tlast       (port_tlast),
    .tdata       (port_tdata),
    .tuser       (port_tuser),
    .fwd_start   (sch_fwd_start),
    .fwd_idle    (fft_fwd_idle),
    .fwd_valid   (fft_fwd_valid),
    .fwd_addr    (fft_fwd_addr),
    .fwd_last    (fft_fwd_last),
    .inv_in_valid(sch_inv_valid),
    .inv_in_last (sch_inv_last),
    .inv_in_count(u_inv.in_count),
    .inv_valid   (fft_inv_valid),
    .inv_addr    (fft_inv_addr),
    .inv_last    (fft_inv_last),
    .inv_sat     (fft_inv_sat),
    .rx_done     (fft_rx_done),
    .rx_code     (fft_rx_code)
);
