module pfd_ram_tp_checker #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data,
    input logic                     perr
);

  logic [WIDTH-1:0] model[DEPTH];
  logic written[DEPTH];
  logic read_q;
  logic expect_known_q;
  logic [WIDTH-1:0] expected_q;

  // a read of the word being written returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      expect_known_q <= 1'b0;
      for (int word = 0; word < DEPTH; word++) begin
        written[word] <= 1'b0;
      end
    end else begin
      read_q <= rd_en;
      expect_known_q <= 1'b0;
      if (rd_en && int'(rd_addr) < DEPTH) begin
        expect_known_q <= written[rd_addr];
        expected_q <= model[rd_addr];
      end
      if (wr_en && int'(wr_addr) < DEPTH) begin
        model[wr_addr]   <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end
  end

  known_enables :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("%m: unknown wr_en or rd_en");

  known_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(
      wr_addr
  ) && int'(wr_addr) < DEPTH)
  else $error("%m: bad write address %0d", $sampled(wr_addr));

  known_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(
      rd_addr
  ) && int'(rd_addr) < DEPTH)
  else $error("%m: bad read address %0d", $sampled(rd_addr));

  error_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) perr |-> read_q)
  else $error("%m: perr without a read");

  read_returns_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q && expect_known_q && !perr |-> rd_data == expected_q)
  else $error("%m: read %h, expected %h", $sampled(rd_data), $sampled(expected_q));

  known_error_on_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_q && expect_known_q |-> !$isunknown(
      perr
  ))
  else $error("%m: unknown perr on a written word");

endmodule

bind pfd_ram_tp pfd_ram_tp_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_tp_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .perr   (perr)
);
