module pfd_ilv_gather (
    clk,
    rst_n,
    flush,
    start,
    start_lane,
    start_buf,
    start_bank,
    start_mode,
    bank_hold,
    bank_valid,
    fwd_start,
    fwd_start_bank,
    fwd_start_mode,
    fwd_rd,
    fwd_ready,
    fwd_bank,
    fwd_data,
    busy,
    soft_busy,
    soft_rd,
    soft_lane,
    soft_buf,
    soft_addr,
    soft_data,
    gather_valid,
    gather_addr,
    gather_data,
    gather_last,
    perr
);

  `include "pfd_defs.vh"

  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer PARTS = 4;
  localparam integer BEAT_W = 9;
  localparam integer STEP_W = 10;
  localparam integer WORD_W = 32;
  localparam integer VALUE_W = PFD_SV_W;
  localparam [BEAT_W-1:0] LAST_BEAT = 9'd511;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire start_lane;
  input wire start_buf;
  input wire [BANK_W-1:0] start_bank;
  input wire start_mode;
  input wire [PFD_BANKS-1:0] bank_hold;
  input wire [PFD_BANKS-1:0] bank_valid;
  output wire fwd_start;
  output wire [BANK_W-1:0] fwd_start_bank;
  output wire fwd_start_mode;
  output wire fwd_rd;
  input wire fwd_ready;
  output wire [BANK_W-1:0] fwd_bank;
  input wire [PARTS*POS_W-1:0] fwd_data;
  output wire busy;
  output reg [3:0] soft_busy;
  output wire [PARTS-1:0] soft_rd;
  output wire soft_lane;
  output wire soft_buf;
  output wire [PARTS*STEP_W-1:0] soft_addr;
  input wire [PARTS*WORD_W-1:0] soft_data;
  output wire gather_valid;
  output wire [BEAT_W-1:0] gather_addr;
  output wire [PFD_PAIR_W-1:0] gather_data;
  output wire gather_last;
  output wire perr;

  // one request may wait behind a running gather or a bank rebuild
  reg                    pend_q;
  reg                    pend_lane_q;
  reg                    pend_buf_q;
  reg  [     BANK_W-1:0] pend_bank_q;
  reg                    pend_mode_q;

  reg                    run_q;
  reg  [     BEAT_W-1:0] beat_q;
  reg                    run_lane_q;
  reg                    run_buf_q;
  reg  [     BANK_W-1:0] run_bank_q;
  reg                    run_mode_q;
  reg                    run_invalid_q;
  reg                    invalid_start_q;

  reg                    g1_valid_q;
  reg  [     BEAT_W-1:0] g1_beat_q;
  reg                    g1_mode_q;
  reg                    g1_lane_q;
  reg                    g1_buf_q;
  reg                    g1_invalid_q;
  reg                    g2_valid_q;
  reg                    g2_lane_q;
  reg                    g2_buf_q;
  reg  [     BEAT_W-1:0] g2_beat_q;
  reg                    g2_mode_q;
  reg  [PARTS*POS_W-1:0] g2_code_q;
  reg                    g2_invalid_q;
  reg                    g3_valid_q;
  reg  [     BEAT_W-1:0] g3_beat_q;
  reg                    g3_mode_q;
  reg  [      PARTS-1:0] g3_half_q;
  reg                    g3_invalid_q;

  reg                    out_valid_q;
  reg  [     BEAT_W-1:0] out_addr_q;
  reg  [ PFD_PAIR_W-1:0] out_data_q;

  // flush copy of the gather
  reg                    flush_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  wire                   launch = !run_q && pend_q && !bank_hold[pend_bank_q];
  wire                   take = run_q && fwd_ready;

  // table streams start with the gather
  assign fwd_start = launch;
  assign fwd_start_bank = pend_bank_q;
  assign fwd_start_mode = pend_mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q          <= 1'b0;
      pend_lane_q     <= 1'b0;
      pend_buf_q      <= 1'b0;
      pend_bank_q     <= {BANK_W{1'b0}};
      pend_mode_q     <= 1'b0;
      run_q           <= 1'b0;
      beat_q          <= {BEAT_W{1'b0}};
      run_lane_q      <= 1'b0;
      run_buf_q       <= 1'b0;
      run_bank_q      <= {BANK_W{1'b0}};
      run_mode_q      <= 1'b0;
      run_invalid_q   <= 1'b0;
      invalid_start_q <= 1'b0;
    end else if (flush_q) begin
      pend_q          <= 1'b0;
      pend_lane_q     <= 1'b0;
      pend_buf_q      <= 1'b0;
      pend_bank_q     <= {BANK_W{1'b0}};
      pend_mode_q     <= 1'b0;
      run_q           <= 1'b0;
      beat_q          <= {BEAT_W{1'b0}};
      run_lane_q      <= 1'b0;
      run_buf_q       <= 1'b0;
      run_bank_q      <= {BANK_W{1'b0}};
      run_mode_q      <= 1'b0;
      run_invalid_q   <= 1'b0;
      invalid_start_q <= 1'b0;
    end else begin
      invalid_start_q <= launch && !bank_valid[pend_bank_q];

      if (start) begin
        pend_q      <= 1'b1;
        pend_lane_q <= start_lane;
        pend_buf_q  <= start_buf;
        pend_bank_q <= start_bank;
        pend_mode_q <= start_mode;
      end else if (launch) begin
        pend_q <= 1'b0;
      end

      if (launch) begin
        run_q         <= 1'b1;
        beat_q        <= {BEAT_W{1'b0}};
        run_lane_q    <= pend_lane_q;
        run_buf_q     <= pend_buf_q;
        run_bank_q    <= pend_bank_q;
        run_mode_q    <= pend_mode_q;
        run_invalid_q <= !bank_valid[pend_bank_q];
      end else if (take) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == LAST_BEAT) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // stage 1: T returns the code positions of channel positions 2j, 2j + 1,
  // 2j + 1024 and 2j + 1025 (symbol tables: symbols j and j + 512, one from
  // each half)
  reg [PARTS*POS_W-1:0] code;
  always @* begin
    code = fwd_data;
    if (g1_mode_q) begin
      code[POS_W+:POS_W] = fwd_data[2*POS_W+:POS_W];
    end
  end

  // stage 2: soft values at those code positions, one copy each
  reg [PARTS-1:0] g2_read;
  reg [PARTS*STEP_W-1:0] g2_addr;
  integer k;
  always @* begin
    for (k = 0; k < PARTS; k = k + 1) begin
      g2_read[k] = g2_valid_q && (!g2_mode_q || k < 2);
      g2_addr[k*STEP_W+:STEP_W] = g2_mode_q ? g2_code_q[k*POS_W+:STEP_W]
          : g2_code_q[k*POS_W+1+:STEP_W];
    end
  end

  // stage 3: QPSK takes the half word of each code bit
  reg [PFD_PAIR_W-1:0] values;
  always @* begin
    values = soft_data[0+:2*WORD_W];
    if (!g3_mode_q) begin
      for (k = 0; k < PARTS; k = k + 1) begin
        values[k*VALUE_W+:VALUE_W] = soft_data[k*WORD_W+g3_half_q[k]*VALUE_W+:VALUE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q  <= 1'b0;
      g2_valid_q  <= 1'b0;
      g3_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush_q) begin
      g1_valid_q  <= 1'b0;
      g2_valid_q  <= 1'b0;
      g3_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      g1_valid_q  <= take;
      g2_valid_q  <= g1_valid_q;
      g3_valid_q  <= g2_valid_q;
      out_valid_q <= g3_valid_q;
    end
  end

  always @(posedge clk) begin
    g1_beat_q <= beat_q;
    g1_mode_q <= run_mode_q;
    g1_lane_q <= run_lane_q;
    g1_buf_q <= run_buf_q;
    g1_invalid_q <= run_invalid_q;
    g2_lane_q <= g1_lane_q;
    g2_buf_q <= g1_buf_q;
    g2_beat_q <= g1_beat_q;
    g2_mode_q <= g1_mode_q;
    g2_code_q <= code;
    g2_invalid_q <= g1_invalid_q;
    g3_beat_q <= g2_beat_q;
    g3_mode_q <= g2_mode_q;
    g3_invalid_q <= g2_invalid_q;
    for (k = 0; k < PARTS; k = k + 1) begin
      g3_half_q[k] <= g2_code_q[k*POS_W];
    end
    out_addr_q <= g3_beat_q;
    // a gather on an invalid bank sends zeros
    out_data_q <= g3_invalid_q ? {PFD_PAIR_W{1'b0}} : values;
  end

  // soft-value buffers that a waiting or running gather has still to read
  always @* begin
    soft_busy = 4'd0;
    if (pend_q) begin
      soft_busy[{pend_lane_q, pend_buf_q}] = 1'b1;
    end
    if (run_q || g1_valid_q) begin
      soft_busy[{run_lane_q, run_buf_q}] = 1'b1;
    end
    if (g1_valid_q) begin
      soft_busy[{g1_lane_q, g1_buf_q}] = 1'b1;
    end
    if (g2_valid_q) begin
      soft_busy[{g2_lane_q, g2_buf_q}] = 1'b1;
    end
  end

  assign fwd_rd       = take;
  assign fwd_bank     = run_bank_q;
  assign busy         = run_q;
  assign soft_rd      = g2_read;
  assign soft_lane    = g2_lane_q;
  assign soft_buf     = g2_buf_q;
  assign soft_addr    = g2_addr;
  assign gather_valid = out_valid_q;
  assign gather_addr  = out_addr_q;
  assign gather_data  = out_data_q;
  assign gather_last  = out_valid_q && out_addr_q == LAST_BEAT;
  assign perr         = invalid_start_q;

endmodule
