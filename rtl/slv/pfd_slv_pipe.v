module pfd_slv_pipe #(
    parameter integer WIDTH  = 8,
    parameter integer STAGES = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  genvar index;
  generate
    for (index = 0; index < STAGES; index = index + 1) begin : g_stage
      reg [WIDTH-1:0] value;
      if (index == 0) begin : g_first
        always @(posedge clk) value <= din;
      end else begin : g_next
        always @(posedge clk) value <= g_stage[index-1].value;
      end
    end
  endgenerate

  assign dout = g_stage[STAGES-1].value;

endmodule
