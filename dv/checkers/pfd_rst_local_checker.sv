module pfd_rst_local_checker #(
    parameter int FANOUT = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [FANOUT-1:0] rst_local_n
);

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  held_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> rst_local_n == '0)
  else $error("%m: local reset %b released while rst_n is low", $sampled(rst_local_n));

  released_together :
  assert property (@(posedge clk) clocked |-> rst_local_n == '0 || rst_local_n == '1)
  else $error("%m: local reset copies differ: %b", $sampled(rst_local_n));

  release_after_two_edges :
  assert property (@(posedge clk) $rose(rst_local_n[0]) |-> $past(rst_n) && $past(rst_n, 2))
  else $error("%m: local reset released early");

  release_not_late :
  assert property (@(posedge clk) rst_n && $past(rst_n) && $past(rst_n, 2) |-> rst_local_n == '1)
  else $error("%m: local reset still low");

endmodule

bind pfd_rst_local pfd_rst_local_checker #(
    .FANOUT(FANOUT)
) u_rst_local_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_local_n(rst_local_n)
);
