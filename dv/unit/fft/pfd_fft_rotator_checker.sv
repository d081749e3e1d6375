module pfd_fft_rotator_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       in_valid,
    input logic [8:0] in_index,
    input logic [8:0] next_index
);

  // the twiddles of a beat are looked up before it arrives, from the beat count
  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid |-> in_index == next_index)
  else
    $error("%m: beat %0d arrived where %0d was expected", $sampled(in_index), $sampled(next_index));

endmodule

bind pfd_fft_rotator pfd_fft_rotator_checker u_rotator_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_index  (in_index),
    .next_index(next_index)
);
