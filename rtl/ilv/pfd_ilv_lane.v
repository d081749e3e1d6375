module pfd_ilv_lane (
    clk,
    rst_n,
    flush,
    assign_valid,
    assign_user,
    assign_bank,
    assign_mode,
    assign_free,
    llr_valid,
    llr_addr,
    llr_user,
    llr_data,
    llr_last,
    bank_hold,
    bank_valid,
    soft_hold,
    start,
    start_user,
    start_bank,
    start_mode,
    tinv_rd,
    tinv_ready,
    tinv_bank,
    tinv_data,
    busy,
    dec_valid,
    dec_ready,
    dec_data,
    dec_first,
    dec_last,
    dec_user,
    dec_mode,
    perr
);

  `include "pfd_defs.vh"

  localparam integer BUFFERS = 2;
  localparam integer COPIES = 2;
  localparam integer USER_W = 3;
  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer STEP_W = 10;
  localparam integer WORDS = 512;
  localparam integer WORD_ADDR_W = 9;
  localparam integer WORD_W = 32;
  localparam integer METRIC_W = 16;
  localparam integer INV_W = 2 * POS_W;
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_COUNT_W = 4;
  localparam integer OUT_W = METRIC_W + USER_W + 3;
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH[OUT_COUNT_W:0];
  localparam [STEP_W-1:0] LAST_STEP = 10'd1023;

  // buffer states
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;
  localparam [1:0] BUF_READ = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire assign_valid;
  input wire [USER_W-1:0] assign_user;
  input wire [BANK_W-1:0] assign_bank;
  input wire assign_mode;
  output wire assign_free;
  input wire llr_valid;
  input wire [WORD_ADDR_W-1:0] llr_addr;
  input wire [USER_W-1:0] llr_user;
  input wire [WORD_W-1:0] llr_data;
  input wire llr_last;
  input wire [PFD_BANKS-1:0] bank_hold;
  input wire [PFD_BANKS-1:0] bank_valid;
  input wire soft_hold;
  output wire start;
  output wire [USER_W-1:0] start_user;
  output wire [BANK_W-1:0] start_bank;
  output wire start_mode;
  output wire tinv_rd;
  input wire tinv_ready;
  output wire [BANK_W-1:0] tinv_bank;
  input wire [INV_W-1:0] tinv_data;
  output wire busy;
  output wire dec_valid;
  input wire dec_ready;
  output wire [METRIC_W-1:0] dec_data;
  output wire dec_first;
  output wire dec_last;
  output wire [USER_W-1:0] dec_user;
  output wire dec_mode;
  output wire perr;

  // metric buffers
  reg [1:0] state_q[0:BUFFERS-1];
  reg [USER_W-1:0] buf_user_q[0:BUFFERS-1];
  reg [BANK_W-1:0] buf_bank_q[0:BUFFERS-1];
  reg [BUFFERS-1:0] buf_mode_q;
  reg assign_ptr_q;
  reg read_ptr_q;

  // deinterleave issue
  reg run_q;
  reg [STEP_W-1:0] step_q;
  reg run_buf_q;
  reg [USER_W-1:0] run_user_q;
  reg [BANK_W-1:0] run_bank_q;
  reg run_mode_q;
  reg run_invalid_q;
  reg invalid_start_q;

  // pipeline: inverse table read, metric read, output queue
  reg d1_valid_q;
  reg d1_first_q;
  reg d1_last_q;
  reg d1_buf_q;
  reg [USER_W-1:0] d1_user_q;
  reg d1_mode_q;
  reg d1_invalid_q;
  reg d2_valid_q;
  reg d2_first_q;
  reg d2_last_q;
  reg d2_buf_q;
  reg [USER_W-1:0] d2_user_q;
  reg d2_mode_q;
  reg d2_invalid_q;
  reg [POS_W-1:0] d2_even_q;
  reg [POS_W-1:0] d2_odd_q;
  reg d3_valid_q;
  reg d3_first_q;
  reg d3_last_q;
  reg d3_buf_q;
  reg [USER_W-1:0] d3_user_q;
  reg d3_mode_q;
  reg d3_invalid_q;
  reg [1:0] d3_select0_q;
  reg [1:0] d3_select1_q;

  // flush copy of the lane
  reg flush_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  wire [OUT_COUNT_W-1:0] out_count;
  wire [2:0] in_flight = {2'd0, d1_valid_q} + {2'd0, d2_valid_q} + {2'd0, d3_valid_q};
  wire credit = {1'b0, out_count} + {2'd0, in_flight} < OUT_LIMIT;
  wire issue = run_q && credit && tinv_ready;

  // buffers are filled and read in the order they were assigned
  wire launch = !run_q && state_q[read_ptr_q] == BUF_FULL && !bank_hold[buf_bank_q[read_ptr_q]]
      && !soft_hold;

  // writes from pfd_map go to the filling buffer of the beat's user
  wire [BUFFERS-1:0] fill_hit;
  genvar g;
  generate
    for (g = 0; g < BUFFERS; g = g + 1) begin : g_hit
      assign fill_hit[g] = llr_valid && state_q[g] == BUF_FILL && buf_user_q[g] == llr_user;
    end
  endgenerate

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < BUFFERS; i = i + 1) begin
        state_q[i]    <= BUF_FREE;
        buf_user_q[i] <= {USER_W{1'b0}};
        buf_bank_q[i] <= {BANK_W{1'b0}};
      end
      buf_mode_q      <= {BUFFERS{1'b0}};
      assign_ptr_q    <= 1'b0;
      read_ptr_q      <= 1'b0;
      run_q           <= 1'b0;
      step_q          <= {STEP_W{1'b0}};
      run_buf_q       <= 1'b0;
      run_user_q      <= {USER_W{1'b0}};
      run_bank_q      <= {BANK_W{1'b0}};
      run_mode_q      <= 1'b0;
      run_invalid_q   <= 1'b0;
      invalid_start_q <= 1'b0;
    end else if (flush_q) begin
      for (i = 0; i < BUFFERS; i = i + 1) begin
        state_q[i]    <= BUF_FREE;
        buf_user_q[i] <= {USER_W{1'b0}};
        buf_bank_q[i] <= {BANK_W{1'b0}};
      end
      buf_mode_q      <= {BUFFERS{1'b0}};
      assign_ptr_q    <= 1'b0;
      read_ptr_q      <= 1'b0;
      run_q           <= 1'b0;
      step_q          <= {STEP_W{1'b0}};
      run_buf_q       <= 1'b0;
      run_user_q      <= {USER_W{1'b0}};
      run_bank_q      <= {BANK_W{1'b0}};
      run_mode_q      <= 1'b0;
      run_invalid_q   <= 1'b0;
      invalid_start_q <= 1'b0;
    end else begin
      invalid_start_q <= launch && !bank_valid[buf_bank_q[read_ptr_q]];

      for (i = 0; i < BUFFERS; i = i + 1) begin
        if (fill_hit[i] && llr_last) begin
          state_q[i] <= BUF_FULL;
        end
      end

      if (d2_valid_q && d2_last_q) begin
        state_q[d2_buf_q] <= BUF_FREE;
      end

      if (assign_valid) begin
        state_q[assign_ptr_q] <= BUF_FILL;
        buf_user_q[assign_ptr_q] <= assign_user;
        buf_bank_q[assign_ptr_q] <= assign_bank;
        buf_mode_q[assign_ptr_q] <= assign_mode;
        assign_ptr_q <= !assign_ptr_q;
      end

      if (launch) begin
        state_q[read_ptr_q] <= BUF_READ;
        read_ptr_q <= !read_ptr_q;
        run_q <= 1'b1;
        step_q <= {STEP_W{1'b0}};
        run_buf_q <= read_ptr_q;
        run_user_q <= buf_user_q[read_ptr_q];
        run_bank_q <= buf_bank_q[read_ptr_q];
        run_mode_q <= buf_mode_q[read_ptr_q];
        run_invalid_q <= !bank_valid[buf_bank_q[read_ptr_q]];
      end else if (issue) begin
        step_q <= step_q + 1'b1;
        if (step_q == LAST_STEP) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // stage 1: the inverse table returns the channel positions of the step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
    end else if (flush_q) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= issue;
      d2_valid_q <= d1_valid_q;
      d3_valid_q <= d2_valid_q;
    end
  end

  always @(posedge clk) begin
    d1_first_q   <= step_q == {STEP_W{1'b0}};
    d1_last_q    <= step_q == LAST_STEP;
    d1_buf_q     <= run_buf_q;
    d1_user_q    <= run_user_q;
    d1_mode_q    <= run_mode_q;
    d1_invalid_q <= run_invalid_q;

    d2_first_q   <= d1_first_q;
    d2_last_q    <= d1_last_q;
    d2_buf_q     <= d1_buf_q;
    d2_user_q    <= d1_user_q;
    d2_mode_q    <= d1_mode_q;
    d2_invalid_q <= d1_invalid_q;
    d2_even_q    <= tinv_data[0+:POS_W];
    d2_odd_q     <= tinv_data[POS_W+:POS_W];

    d3_first_q   <= d2_first_q;
    d3_last_q    <= d2_last_q;
    d3_buf_q     <= d2_buf_q;
    d3_user_q    <= d2_user_q;
    d3_mode_q    <= d2_mode_q;
    d3_invalid_q <= d2_invalid_q;
    d3_select0_q <= d2_mode_q ? {d2_even_q[9], 1'b0} : {d2_even_q[10], d2_even_q[0]};
    d3_select1_q <= {d2_odd_q[10], d2_odd_q[0]};
  end

  // metric buffers, two copies each for the two reads of a step; a word holds
  // symbols j and j + 512, so bit position m sits in word m[9:1]
  wire [WORD_ADDR_W-1:0] read_word0 = d2_mode_q ? d2_even_q[8:0] : d2_even_q[9:1];
  wire [WORD_ADDR_W-1:0] read_word1 = d2_odd_q[9:1];
  wire [BUFFERS*COPIES*WORD_W-1:0] copy_rdata;
  wire [BUFFERS*COPIES-1:0] copy_perr;

  genvar c;
  generate
    for (g = 0; g < BUFFERS; g = g + 1) begin : g_buf
      for (c = 0; c < COPIES; c = c + 1) begin : g_copy
        wire read = d2_valid_q && d2_buf_q == g && (c == 0 || !d2_mode_q);
        wire [WORD_ADDR_W-1:0] read_addr = c == 0 ? read_word0 : read_word1;

        pfd_ram_sp #(
            .DEPTH(WORDS),
            .WIDTH(WORD_W)
        ) u_ram (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (fill_hit[g] || read),
            .we   (fill_hit[g]),
            .addr (fill_hit[g] ? llr_addr : read_addr),
            .wdata(llr_data),
            .rdata(copy_rdata[(g*COPIES+c)*WORD_W+:WORD_W]),
            .perr (copy_perr[g*COPIES+c])
        );
      end
    end
  endgenerate

  // stage 3: pick the metrics of the step
  wire [COPIES*WORD_W-1:0] read_words = copy_rdata[d3_buf_q*COPIES*WORD_W+:COPIES*WORD_W];
  wire [METRIC_W-1:0] half0 = read_words[d3_select0_q[1]*METRIC_W+:METRIC_W];
  wire [METRIC_W-1:0] half1 = read_words[WORD_W+d3_select1_q[1]*METRIC_W+:METRIC_W];
  wire [PFD_LLR_W-1:0] llr0 = half0[d3_select0_q[0]*PFD_LLR_W+:PFD_LLR_W];
  wire [PFD_LLR_W-1:0] llr1 = half1[d3_select1_q[0]*PFD_LLR_W+:PFD_LLR_W];
  wire [METRIC_W-1:0] picked = d3_mode_q ? half0 : {llr1, llr0};

  // a run on an invalid bank feeds zeros and reports a parity error at its start
  wire [METRIC_W-1:0] metrics = d3_invalid_q ? {METRIC_W{1'b0}} : picked;

  wire [OUT_W-1:0] out_word;
  wire out_valid;

  // The flush empties the queue by popping it, one entry a cycle, so it must hold no more
  // entries than the flush has cycles.
  generate
    if (OUT_DEPTH > PFD_FLUSH_CYCLES) begin : g_error_flush
      pfd_ilv_lane_queue_longer_than_flush u_error ();
    end
  endgenerate

  // credits keep the queue from filling, so its ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  pfd_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d3_valid_q && !flush_q),
      .in_ready (),
      .in_data  ({d3_mode_q, d3_user_q, d3_last_q, d3_first_q, metrics}),
      .out_valid(out_valid),
      .out_ready(dec_ready || flush_q),
      .out_data (out_word),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dec_valid   = out_valid && !flush_q;
  assign dec_data    = out_word[0+:METRIC_W];
  assign dec_first   = out_word[METRIC_W];
  assign dec_last    = out_word[METRIC_W+1];
  assign dec_user    = out_word[METRIC_W+2+:USER_W];
  assign dec_mode    = out_word[OUT_W-1];

  assign assign_free = state_q[assign_ptr_q] == BUF_FREE;
  assign start       = launch;
  assign start_user  = buf_user_q[read_ptr_q];
  assign start_bank  = buf_bank_q[read_ptr_q];
  assign start_mode  = buf_mode_q[read_ptr_q];
  assign tinv_rd     = issue;
  assign tinv_bank   = run_bank_q;
  assign busy        = run_q;
  assign perr        = |copy_perr || invalid_start_q;

endmodule
