module pfd_ram_tp #(
    parameter integer DEPTH = 32,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    output wire                     perr
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer PARITY_W = (WIDTH + 7) / 8;
  localparam integer WORD_W = WIDTH + PARITY_W;
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_FLOPS = (DEPTH * WORD_W <= FLOP_BITS_MAX) ? 1 : 0;
  localparam integer MACRO_KINDS = 2;
  localparam integer ROWS_MAX = 8;

  // constant functions run only at elaboration, so they are left out of coverage
  /* verilator coverage_off */
  // register file table: depth, width and placed area with halo (um^2) plus 400
  // fakeregfile_128x64 is left out because the router cannot reach its pins: their ends stop
  // 0.024 um short of the macro's M4 supply straps, which left shorts along every pin edge
  function integer macro_depth(input integer kind);
    begin
      case (kind)
        0: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width(input integer kind);
    begin
      case (kind)
        0: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_cost(input integer kind);
    begin
      case (kind)
        0: macro_cost = 796;
        default: macro_cost = 610;
      endcase
    end
  endfunction

  `include "pfd_ram_pick.vh"
  /* verilator coverage_on */

  wire [PARITY_W-1:0] write_parity;
  wire [PARITY_W-1:0] read_parity;
  wire [  WORD_W-1:0] write_word;
  wire [  WORD_W-1:0] read_word;
  reg                 read_valid_q;

  // parity
  pfd_parity #(
      .WIDTH(WIDTH)
  ) u_write_parity (
      .data  (wr_data),
      .parity(write_parity)
  );

  assign write_word = {write_parity, wr_data};

  pfd_parity #(
      .WIDTH(WIDTH)
  ) u_read_parity (
      .data  (read_word[WIDTH-1:0]),
      .parity(read_parity)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rd_en;
    end
  end

  assign rd_data = read_word[WIDTH-1:0];
  assign perr    = read_valid_q && (read_parity != read_word[WORD_W-1:WIDTH]);

  genvar row;
  genvar column;

  generate
    if (DEPTH < 2) begin : g_error
      pfd_ram_tp_needs_depth_of_two_or_more u_error ();
    end

    if (USE_FLOPS != 0) begin : g_flops
      reg [WORD_W-1:0] mem[0:DEPTH-1];
      reg [WORD_W-1:0] read_word_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= write_word;
        end
        if (rd_en) begin
          read_word_q <= mem[rd_addr];
        end
      end

      assign read_word = read_word_q;

    end else begin : g_macros
      localparam integer KIND = pick_macro(DEPTH, WORD_W);
      localparam integer MACRO_DEPTH = macro_depth(KIND);
      localparam integer MACRO_WIDTH = macro_width(KIND);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer COLUMNS = (WORD_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;

      wire [     PADDED_W-1:0] write_padded;
      wire [ MACRO_ADDR_W-1:0] write_macro_addr;
      wire [ MACRO_ADDR_W-1:0] read_macro_addr;
      wire [        ROW_W-1:0] write_row;
      wire [        ROW_W-1:0] read_row;
      wire [ROWS*PADDED_W-1:0] row_words;

      // deeper arrays are built by their owner from one-port banks
      if (ROWS > ROWS_MAX) begin : g_too_deep
        pfd_ram_tp_over_512_words_above_4096_bits u_error ();
      end

      // address split
      if (PADDED_W > WORD_W) begin : g_pad
        assign write_padded = {{(PADDED_W - WORD_W) {1'b0}}, write_word};
      end else begin : g_no_pad
        assign write_padded = write_word;
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign write_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign read_macro_addr  = rd_addr[MACRO_ADDR_W-1:0];
        assign write_row        = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row         = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign write_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign read_macro_addr  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign write_row        = {ROW_W{1'b0}};
        assign read_row         = {ROW_W{1'b0}};
      end else begin : g_one_row
        assign write_macro_addr = wr_addr;
        assign read_macro_addr  = rd_addr;
        assign write_row        = {ROW_W{1'b0}};
        assign read_row         = {ROW_W{1'b0}};
      end

      // tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire row_write = wr_en && (write_row == ROW_INDEX);
        wire row_read = rd_en && (read_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] column_wdata = write_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] column_rdata;

          case (KIND)
            0: begin : g_macro
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (row_read),
                  .wen_in   (row_write),
                  .raddr_in (read_macro_addr),
                  .waddr_in (write_macro_addr),
                  .wdata_in (column_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rdata_out(column_rdata)
              );
            end
            default:
            begin : g_macro
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (row_read),
                  .wen_in   (row_write),
                  .raddr_in (read_macro_addr),
                  .waddr_in (write_macro_addr),
                  .wdata_in (column_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rdata_out(column_rdata)
              );
            end
          endcase

          assign row_words[row*PADDED_W+column*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;
        end
      end

      pfd_ram_rowmux #(
          .ROWS    (ROWS),
          .ROW_W   (ROW_W),
          .PADDED_W(PADDED_W),
          .WORD_W  (WORD_W)
      ) u_rowmux (
          .clk      (clk),
          .rst_n    (rst_n),
          .read     (rd_en),
          .read_row (read_row),
          .row_words(row_words),
          .read_word(read_word)
      );
    end
  endgenerate

endmodule
