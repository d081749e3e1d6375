module fakeram7_64x21 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in,
    output reg  [20:0] rd_out
);

  reg [20:0] mem[0:63];

  integer word;

  wire addr_known = (^addr_in === 1'b0) || (^addr_in === 1'b1);

  // an unknown control spoils the output, and every word if it may be a write
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && addr_known) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && addr_known) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {21{1'bx}};
      if (we_in !== 1'b0) begin
        for (word = 0; word < 64; word = word + 1) begin
          mem[word] <= {21{1'bx}};
        end
      end
    end
  end

endmodule
