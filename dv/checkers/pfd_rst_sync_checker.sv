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

  // Rising edges since rst_n rose, up to two. The fall of rst_n clears the count at once, because a
  // low pulse that ends between two rising edges is never sampled low.
  logic [1:0] edges_since_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 2'd0;
    end else if (edges_since_release != 2'd2) begin
      edges_since_release <= edges_since_release + 2'd1;
    end
  end

  held_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !rst_sync_n)
  else $error("%m: synchronized reset released while rst_n is low");

  release_after_two_edges :
  assert property (@(posedge clk) clocked && rst_n && edges_since_release != 2'd2 |-> !rst_sync_n)
  else
    $error(
        "%m: synchronized reset released early, high on rising edge %0d after rst_n rose",
        $sampled(
            edges_since_release
        ) + 1
    );

  release_not_late :
  assert property (@(posedge clk) clocked && edges_since_release == 2'd2 |-> rst_sync_n)
  else $error("%m: synchronized reset still low");

endmodule

bind pfd_rst_sync pfd_rst_sync_checker u_rst_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
