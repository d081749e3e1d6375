module pfd_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata,
    output wire                     perr
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer PARITY_W = (WIDTH + 7) / 8;
  localparam integer WORD_W = WIDTH + PARITY_W;
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_FLOPS = (DEPTH * WORD_W <= FLOP_BITS_MAX) ? 1 : 0;
  localparam integer MACRO_KINDS = 15;

  // constant functions run only at elaboration, so they are left out of coverage
  /* verilator coverage_off */
  // macro table: depth, width and placed area with halo (um^2) plus 400 for pins and the read mux
  function integer macro_depth(input integer kind);
    begin
      case (kind)
        0: macro_depth = 2048;
        1, 2, 3, 10, 11: macro_depth = 256;
        4: macro_depth = 128;
        9: macro_depth = 512;
        14: macro_depth = 32;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width(input integer kind);
    begin
      case (kind)
        0: macro_width = 39;
        1, 5: macro_width = 256;
        2: macro_width = 32;
        3: macro_width = 34;
        4, 10: macro_width = 64;
        6: macro_width = 21;
        7: macro_width = 25;
        8: macro_width = 28;
        9: macro_width = 8;
        11: macro_width = 128;
        12: macro_width = 20;
        13: macro_width = 22;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_cost(input integer kind);
    begin
      case (kind)
        0: macro_cost = 4551;
        1: macro_cost = 3678;
        2: macro_cost = 969;
        3: macro_cost = 995;
        4: macro_cost = 930;
        5: macro_cost = 2292;
        6: macro_cost = 545;
        7: macro_cost = 571;
        8: macro_cost = 586;
        9: macro_cost = 776;
        10: macro_cost = 1353;
        11: macro_cost = 2223;
        12: macro_cost = 542;
        13: macro_cost = 550;
        default: macro_cost = 553;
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
      .data  (wdata),
      .parity(write_parity)
  );

  assign write_word = {write_parity, wdata};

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
      read_valid_q <= en && !we;
    end
  end

  assign rdata = read_word[WIDTH-1:0];
  assign perr  = read_valid_q && (read_parity != read_word[WORD_W-1:WIDTH]);

  genvar row;
  genvar column;

  generate
    if (DEPTH < 2) begin : g_error
      pfd_ram_sp_needs_depth_of_two_or_more u_error ();
    end

    if (USE_FLOPS != 0) begin : g_flops
      reg [WORD_W-1:0] mem[0:DEPTH-1];
      reg [WORD_W-1:0] read_word_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= write_word;
        end
        if (en && !we) begin
          read_word_q <= mem[addr];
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
      wire [ MACRO_ADDR_W-1:0] macro_addr;
      wire [        ROW_W-1:0] addr_row;
      wire [ROWS*PADDED_W-1:0] row_words;

      // address split
      if (PADDED_W > WORD_W) begin : g_pad
        assign write_padded = {{(PADDED_W - WORD_W) {1'b0}}, write_word};
      end else begin : g_no_pad
        assign write_padded = write_word;
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign addr_row   = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W < MACRO_ADDR_W) begin : g_short
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign addr_row   = {ROW_W{1'b0}};
      end else begin : g_one_row
        assign macro_addr = addr;
        assign addr_row   = {ROW_W{1'b0}};
      end

      // tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire row_enable = en && (addr_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] column_wdata = write_padded[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] column_rdata;

          case (KIND)
            0: begin : g_macro
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            1: begin : g_macro
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            2: begin : g_macro
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            3: begin : g_macro
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            4: begin : g_macro
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            5: begin : g_macro
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            6: begin : g_macro
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            7: begin : g_macro
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            8: begin : g_macro
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            9: begin : g_macro
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            10: begin : g_macro
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            11: begin : g_macro
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            12: begin : g_macro
              fakeram_64x20 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            13: begin : g_macro
              fakeram_64x22 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
              );
            end
            default:
            begin : g_macro
              fakeram_32x46 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (column_wdata),
                  .rd_out (column_rdata)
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
          .read     (en && !we),
          .read_row (addr_row),
          .row_words(row_words),
          .read_word(read_word)
      );
    end
  endgenerate

endmodule
