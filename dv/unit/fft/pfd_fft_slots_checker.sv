module pfd_fft_slots_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] write_valid,
    input logic [3:0] write_slot,
    input logic       read_valid,
    input logic       read_slot,
    input logic [1:0] read_antenna
);

  // the forward engine never reads a slot that a framer writes
  no_read_of_written_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> !(write_valid[read_antenna] && write_slot[read_antenna] == read_slot))
  else
    $error(
        "%m: slot %0d antenna %0d read while written", $sampled(read_slot), $sampled(read_antenna)
    );

  known_requests :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({write_valid, read_valid}))
  else $error("%m: unknown write or read request");

endmodule

bind pfd_fft_slots pfd_fft_slots_checker u_slots_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_valid (write_valid),
    .write_slot  (write_slot),
    .read_valid  (read_valid),
    .read_slot   (read_slot),
    .read_antenna(read_antenna)
);
