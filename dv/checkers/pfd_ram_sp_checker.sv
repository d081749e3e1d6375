module pfd_ram_sp_checker #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata,
    input logic                     perr
);

  logic [WIDTH-1:0] model[DEPTH];
  logic written[DEPTH];
  logic read_q;
  logic expect_known_q;
  logic [WIDTH-1:0] expected_q;

  // words as last written; a read of a written word must return it unless perr flags it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      expect_known_q <= 1'b0;
      for (int word = 0; word < DEPTH; word++) begin
        written[word] <= 1'b0;
      end
    end else begin
      read_q <= en && !we;
      expect_known_q <= 1'b0;
      if (en && !we && int'(addr) < DEPTH) begin
        expect_known_q <= written[addr];
        expected_q <= model[addr];
      end
      if (en && we && int'(addr) < DEPTH) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end
    end
  end

  known_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("%m: unknown en");

  known_access :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("%m: unknown we or addr");

  address_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> int'(addr) < DEPTH)
  else $error("%m: address %0d past depth %0d", $sampled(addr), DEPTH);

  error_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) perr |-> read_q)
  else $error("%m: perr without a read");

  read_returns_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q && expect_known_q && !perr |-> rdata == expected_q)
  else $error("%m: read %h, expected %h", $sampled(rdata), $sampled(expected_q));

  known_error_on_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_q && expect_known_q |-> !$isunknown(
      perr
  ))
  else $error("%m: unknown perr on a written word");

endmodule

bind pfd_ram_sp pfd_ram_sp_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_sp_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata),
    .perr (perr)
);
