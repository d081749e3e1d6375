module pfd_ilv_soft (
    clk,
    rst_n,
    flush,
    sv_valid,
    sv_step,
    sv_data,
    rd_en,
    rd_buf,
    rd_addr,
    rd_data,
    perr
);

  localparam integer BUFFERS = 2;
  localparam integer COPIES = 4;
  localparam integer STEP_W = 10;
  localparam integer WORDS = 1024;
  localparam integer WORD_W = 32;
  localparam [STEP_W-1:0] LAST_STEP = 10'd1023;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sv_valid;
  input wire [STEP_W-1:0] sv_step;
  input wire [WORD_W-1:0] sv_data;
  input wire [COPIES-1:0] rd_en;
  input wire rd_buf;
  input wire [COPIES*STEP_W-1:0] rd_addr;
  output wire [COPIES*WORD_W-1:0] rd_data;
  output wire perr;

  // a user fills one buffer with exactly 1,024 steps, then the next user takes the other
  reg              write_buf_q;
  reg [STEP_W-1:0] write_count_q;
  reg              read_buf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_buf_q   <= 1'b0;
      write_count_q <= {STEP_W{1'b0}};
      read_buf_q    <= 1'b0;
    end else if (flush) begin
      write_buf_q   <= 1'b0;
      write_count_q <= {STEP_W{1'b0}};
      read_buf_q    <= 1'b0;
    end else begin
      if (sv_valid) begin
        write_count_q <= write_count_q + 1'b1;
        if (write_count_q == LAST_STEP) begin
          write_buf_q <= !write_buf_q;
        end
      end
      if (|rd_en) begin
        read_buf_q <= rd_buf;
      end
    end
  end

  wire [BUFFERS*COPIES*WORD_W-1:0] copy_rdata;
  wire [BUFFERS*COPIES-1:0] copy_perr;

  genvar g;
  genvar c;
  generate
    for (g = 0; g < BUFFERS; g = g + 1) begin : g_buf
      wire write = sv_valid && !flush && write_buf_q == g;

      for (c = 0; c < COPIES; c = c + 1) begin : g_copy
        wire read = rd_en[c] && rd_buf == g;

        pfd_ram_sp #(
            .DEPTH(WORDS),
            .WIDTH(WORD_W)
        ) u_ram (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (write || read),
            .we   (write),
            .addr (write ? sv_step : rd_addr[c*STEP_W+:STEP_W]),
            .wdata(sv_data),
            .rdata(copy_rdata[(g*COPIES+c)*WORD_W+:WORD_W]),
            .perr (copy_perr[g*COPIES+c])
        );
      end
    end
  endgenerate

  assign rd_data = copy_rdata[read_buf_q*COPIES*WORD_W+:COPIES*WORD_W];
  assign perr    = |copy_perr;

endmodule
