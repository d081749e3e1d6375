module pfd_rst_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  held_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !rst_sync_n)
  else $error("%m: synchronized reset released while rst_n is low");

  release_after_two_edges :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n) && $past(rst_n, 2))
  else $error("%m: synchronized reset released early");

  release_not_late :
  assert property (@(posedge clk) rst_n && $past(rst_n) && $past(rst_n, 2) |-> rst_sync_n)
  else $error("%m: synchronized reset still low");

endmodule

bind pfd_rst_sync pfd_rst_sync_checker u_rst_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
