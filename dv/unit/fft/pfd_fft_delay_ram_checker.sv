module pfd_fft_delay_ram_checker #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 36
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic pop,
    input logic head_valid,
    input logic [$clog2(DEPTH):0] stored
);

  // a popped entry has been fetched into the read register
  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop |-> head_valid)
  else $error("%m: pop before the head was fetched");

  stored_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || flush) int'(stored) + int'(head_valid) <= DEPTH)
  else $error("%m: more than %0d entries", DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push |-> int'(stored) + int'(head_valid) < DEPTH || pop)
  else $error("%m: push into a full delay line");

endmodule

bind pfd_fft_delay_ram pfd_fft_delay_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_delay_ram_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .stored    (stored)
);
