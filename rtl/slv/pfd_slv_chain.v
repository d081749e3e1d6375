module pfd_slv_chain #(
    parameter integer WIDTH = 8,
    parameter integer LINKS = 1
) (
    input  wire             clk,
    input  wire [LINKS-1:0] load,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  // link k takes link k - 1 on its own strobe
  genvar index;
  generate
    for (index = 0; index < LINKS; index = index + 1) begin : g_link
      reg [WIDTH-1:0] value;
      if (index == 0) begin : g_first
        always @(posedge clk) begin
          if (load[index]) value <= din;
        end
      end else begin : g_next
        always @(posedge clk) begin
          if (load[index]) value <= g_link[index-1].value;
        end
      end
    end
  endgenerate

  assign dout = g_link[LINKS-1].value;

endmodule
