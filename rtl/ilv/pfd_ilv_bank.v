module pfd_ilv_bank (
    clk,
    rst_n,
    build_en,
    build_bank,
    build_we,
    build_addr,
    load_en,
    load_bank,
    load_addr,
    load_word,
    build_word,
    stream_en,
    stream_bank,
    stream_addr,
    rdata,
    perr,
    read_inverse
);

  parameter integer BANK = 0;

  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer SLOTS = 16;
  localparam integer WORD_W = SLOTS * POS_W;
  localparam integer DEPTH = 256;
  localparam integer ADDR_W = 8;
  localparam [BANK_W-1:0] INDEX = BANK[BANK_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire build_en;
  input wire [BANK_W-1:0] build_bank;
  input wire build_we;
  input wire [ADDR_W-1:0] build_addr;
  input wire load_en;
  input wire [BANK_W-1:0] load_bank;
  input wire [ADDR_W-1:0] load_addr;
  input wire [WORD_W-1:0] load_word;
  input wire [WORD_W-1:0] build_word;
  input wire stream_en;
  input wire [BANK_W-1:0] stream_bank;
  input wire [ADDR_W-1:0] stream_addr;
  output wire [WORD_W-1:0] rdata;
  output wire perr;
  output wire read_inverse;

  // owners of the port, the builder first
  wire own_build = build_en && build_bank == INDEX;
  wire own_load = load_en && load_bank == INDEX;
  wire own_stream = stream_en && stream_bank == INDEX;

  wire en = own_build || own_load || own_stream;
  wire we = own_build ? build_we : own_load;
  wire [ADDR_W-1:0] addr = own_build ? build_addr : own_load ? load_addr : stream_addr;

  // half of the bank that the last read came from
  reg read_inverse_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inverse_q <= 1'b0;
    end else if (en && !we) begin
      read_inverse_q <= addr[ADDR_W-1];
    end
  end

  pfd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(own_build ? build_word : load_word),
      .rdata(rdata),
      .perr (perr)
  );

  assign read_inverse = read_inverse_q;

endmodule
