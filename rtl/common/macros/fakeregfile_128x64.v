module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  integer word;

  wire raddr_known = (^raddr_in === 1'b0) || (^raddr_in === 1'b1);
  wire waddr_known = (^waddr_in === 1'b0) || (^waddr_in === 1'b1);

  // a read of the word being written returns the old word
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && raddr_known) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && waddr_known) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 128; word = word + 1) begin
        mem[word] <= {64{1'bx}};
      end
    end
  end

endmodule
