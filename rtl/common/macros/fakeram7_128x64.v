module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  reg [63:0] mem[0:127];

  integer word;

  wire addr_known = (^addr_in === 1'b0) || (^addr_in === 1'b1);

  // an unknown control spoils the output, and every word if it may be a write
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && addr_known) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && addr_known) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {64{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < 128; word = word + 1) begin
          mem[word] <= {64{1'bx}};
        end
      end
    end
  end

endmodule
