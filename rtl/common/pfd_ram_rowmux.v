module pfd_ram_rowmux #(
    parameter integer ROWS     = 2,
    parameter integer ROW_W    = 1,
    parameter integer PADDED_W = 8,
    parameter integer WORD_W   = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     read,
    input  wire [        ROW_W-1:0] read_row,
    input  wire [ROWS*PADDED_W-1:0] row_words,
    output wire [       WORD_W-1:0] read_word
);

  // output mux on the row of the last read
  genvar row;

  generate
    if (PADDED_W > WORD_W) begin : g_padding
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire [PADDED_W-WORD_W-1:0] unused_padding = row_words[row*PADDED_W+WORD_W+:PADDED_W-WORD_W];
      end
    end

    if (ROWS > 1) begin : g_mux
      reg     [ ROW_W-1:0] read_row_q;
      reg     [WORD_W-1:0] read_padded;
      integer              select;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row_q <= {ROW_W{1'b0}};
        end else if (read) begin
          read_row_q <= read_row;
        end
      end

      always @* begin
        read_padded = row_words[WORD_W-1:0];
        for (select = 1; select < ROWS; select = select + 1) begin
          if (read_row_q == select[ROW_W-1:0]) begin
            read_padded = row_words[select*PADDED_W+:WORD_W];
          end
        end
      end

      assign read_word = read_padded;
    end else begin : g_no_mux
      assign read_word = row_words[WORD_W-1:0];

      // only one row, so the row of a read does not matter
      wire unused_read = read | (|read_row) | clk | rst_n;
    end
  endgenerate

endmodule
