module pfd_rst_local #(
    parameter integer FANOUT = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    output wire [FANOUT-1:0] rst_local_n
);

  reg stage1_q;

  // kept apart so that synthesis does not join the copies into one net again
  (* keep *) reg [FANOUT-1:0] stage2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= 1'b0;
      stage2_q <= {FANOUT{1'b0}};
    end else begin
      stage1_q <= 1'b1;
      stage2_q <= {FANOUT{stage1_q}};
    end
  end

  assign rst_local_n = stage2_q;

endmodule
