module pfd_map_ctx (
    clk,
    rst_n,
    flush,
    sch_ctx_valid,
    sch_ctx_user,
    sch_ctx_mode,
    sch_ctx_q0,
    sch_ctx_var,
    sch_ctx_sh,
    ctx_scale,
    ctx_code,
    ctx_zero,
    ctx_mode,
    ctx_soft_scale
);

  `include "pfd_defs.vh"

  localparam integer USER_W = 3;
  localparam integer PROD_W = PFD_VAR_W + PFD_GAIN_W;
  localparam integer DIFF_W = PROD_W + 1;
  localparam integer DEN_SHIFT = 19;
  localparam integer DEN_RAW_W = DIFF_W - DEN_SHIFT;
  localparam integer RECIP_E_W = 5;
  localparam integer SCALE_W = PFD_RECIP_W - 1;
  localparam integer SCALE_SHIFT = 17;
  localparam integer SCALE_PROD_W = PFD_RECIP_W + 16;
  localparam integer CODE_W = 6;
  localparam integer LEN_W = 6;
  localparam integer TAG_W = USER_W + PFD_SHIFT_W + 2 + CODE_W + PFD_GAIN_W;
  localparam integer TAG_DEPTH = 4;

  // LLR shift e + 16 - sh is coded as m = that + LEFT_MAX, so m = 0 is the largest left shift
  localparam integer DEN_MIN_BITS = $clog2(PFD_DEN_MIN + 1);
  localparam integer LEFT_MAX = (1 << PFD_SHIFT_W) - 1 - 16 - DEN_MIN_BITS;
  localparam integer CODE_BASE_VALUE = 16 + LEFT_MAX;
  localparam [CODE_W-1:0] CODE_BASE = CODE_BASE_VALUE[CODE_W-1:0];

  // 16-QAM metric shift bitlen(q0) + 11 - sh in the same code
  localparam integer QAM_CODE_W = CODE_W + 1;
  localparam integer QAM_CODE_BASE_VALUE = 11 + LEFT_MAX;
  localparam [QAM_CODE_W-1:0] QAM_CODE_BASE = QAM_CODE_BASE_VALUE[QAM_CODE_W-1:0];
  localparam integer QN_W = PFD_GAM_W;
  localparam [LEN_W-1:0] QN_BITS = QN_W[LEN_W-1:0];
  localparam integer QAM_PROD_W = PFD_RECIP_W + 17;
  localparam [QAM_PROD_W-1:0] K16R10 = {{(QAM_PROD_W - 17) {1'b0}}, PFD_K16R10[16:0]};

  // soft-symbol scale Bs = min(2^19 - 1, rshr(q0 rshr(y K10TH, 20), e + 9))
  localparam integer TENTH_PROD_W = PFD_RECIP_W + 17;
  localparam integer TENTH_SHIFT = 20;
  localparam integer TENTH_W = 15;
  localparam [TENTH_PROD_W-1:0] K10TH = {{(TENTH_PROD_W - 17) {1'b0}}, PFD_K10TH[16:0]};
  localparam [TENTH_PROD_W-1:0] TENTH_HALF = 1 << (TENTH_SHIFT - 1);
  localparam integer BS_PROD_W = PFD_GAIN_W + TENTH_W;
  localparam integer BS_PRESHIFT = DEN_MIN_BITS + 8;
  localparam integer BS_HALF_W = BS_PROD_W - BS_PRESHIFT;
  localparam [RECIP_E_W-1:0] E_MIN = DEN_MIN_BITS[RECIP_E_W-1:0];
  localparam [PFD_BS_W-1:0] BS_MAX = {PFD_BS_W{1'b1}};

  localparam integer ONE_FRAC = PFD_VAR_W - 1 + PFD_GAIN_FRAC;
  localparam [DIFF_W-1:0] ONE = {{(DIFF_W - ONE_FRAC - 1) {1'b0}}, 1'b1, {ONE_FRAC{1'b0}}};
  localparam [DEN_RAW_W-1:0] DEN_LOW = PFD_DEN_MIN[DEN_RAW_W-1:0];
  localparam [DEN_RAW_W-1:0] DEN_HIGH = {{(DEN_RAW_W - PFD_DEN_W) {1'b0}}, {PFD_DEN_W{1'b1}}};
  localparam [SCALE_PROD_W-1:0] K2R2 = {{(SCALE_PROD_W - 16) {1'b0}}, PFD_K2R2[15:0]};
  localparam [SCALE_PROD_W-1:0] SCALE_HALF = 1 << (SCALE_SHIFT - 1);
  localparam [QAM_PROD_W-1:0] QAM_SCALE_HALF = 1 << (SCALE_SHIFT - 1);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sch_ctx_valid;
  input wire [USER_W-1:0] sch_ctx_user;
  input wire sch_ctx_mode;
  input wire [PFD_GAIN_W-1:0] sch_ctx_q0;
  input wire [PFD_VAR_W-1:0] sch_ctx_var;
  input wire [PFD_SHIFT_W-1:0] sch_ctx_sh;
  output wire [PFD_NU*SCALE_W-1:0] ctx_scale;
  output wire [PFD_NU*CODE_W-1:0] ctx_code;
  output wire [PFD_NU-1:0] ctx_zero;
  output wire [PFD_NU-1:0] ctx_mode;
  output wire [PFD_NU*PFD_BS_W-1:0] ctx_soft_scale;

  // capture
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg [PFD_GAIN_W-1:0] q0_s1;
  reg [PFD_GAIN_W-1:0] q0_s2;
  reg [PFD_VAR_W-1:0] var_s1;
  reg [USER_W+PFD_SHIFT_W+1:0] tag_s1;
  reg [USER_W+PFD_SHIFT_W+1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [PROD_W-1:0] prod_s2;
  reg [LEN_W-1:0] length_s2;
  reg [PFD_DEN_W-1:0] den_s3;
  reg [QN_W-1:0] qn_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= sch_ctx_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // bit length of q0
  reg [LEN_W-1:0] length;
  integer bit_index;

  always @(*) begin
    length = {LEN_W{1'b0}};
    for (bit_index = 0; bit_index < PFD_GAIN_W; bit_index = bit_index + 1) begin
      if (q0_s1[bit_index]) length = bit_index[LEN_W-1:0] + 1'b1;
    end
  end

  // denominator 1 - var q0 at 18 fractional bits, clamped
  wire [DIFF_W-1:0] diff = ONE - {1'b0, prod_s2};
  wire [DEN_RAW_W-1:0] den_raw = diff[DIFF_W-1:DEN_SHIFT];
  wire [DEN_SHIFT-1:0] unused_den_fraction = diff[DEN_SHIFT-1:0];
  wire den_low = den_raw[DEN_RAW_W-1] || (den_raw < DEN_LOW);
  wire den_high = !den_raw[DEN_RAW_W-1] && (den_raw > DEN_HIGH);

  // q0 >> ds with ds = max(0, bitlen(q0) - 18); a zero gain still gives the reciprocal a legal input
  wire zero_s2 = tag_s2[0];
  wire [LEN_W-1:0] q0_drop = (length_s2 > QN_BITS) ? (length_s2 - QN_BITS) : {LEN_W{1'b0}};
  wire [PFD_GAIN_W-1:0] q0_shifted = q0_s2 >> q0_drop;
  wire [PFD_GAIN_W-QN_W-1:0] unused_q0_high = q0_shifted[PFD_GAIN_W-1:QN_W];
  wire [QN_W-1:0] qn = {q0_shifted[QN_W-1:1], q0_shifted[0] | zero_s2};

  // 16-QAM shift code, below zero only when every nonzero value saturates anyway
  wire [QAM_CODE_W-1:0] qam_code_raw = QAM_CODE_BASE + {1'b0, length_s2} -
      {{(QAM_CODE_W - PFD_SHIFT_W) {1'b0}}, tag_s2[1+:PFD_SHIFT_W]};
  wire [CODE_W-1:0] qam_code = qam_code_raw[QAM_CODE_W-1] ? {CODE_W{1'b0}} :
      qam_code_raw[CODE_W-1:0];

  always @(posedge clk) begin
    if (sch_ctx_valid) begin
      q0_s1  <= sch_ctx_q0;
      var_s1 <= sch_ctx_var;
      tag_s1 <= {sch_ctx_user, sch_ctx_mode, sch_ctx_sh, sch_ctx_q0 == {PFD_GAIN_W{1'b0}}};
    end
    if (valid_s1) begin
      prod_s2   <= var_s1 * q0_s1;
      q0_s2     <= q0_s1;
      length_s2 <= length;
      tag_s2    <= tag_s1;
    end
    if (valid_s2) begin
      den_s3 <= den_low ? DEN_LOW[PFD_DEN_W-1:0] : (den_high ? DEN_HIGH[PFD_DEN_W-1:0] :
          den_raw[PFD_DEN_W-1:0]);
      qn_s3 <= qn;
      tag_s3 <= {tag_s2, qam_code, q0_s2};
    end
  end

  // reciprocals of the denominator and of q0, their latency is covered by the tag queue
  wire recip_valid;
  wire [PFD_RECIP_W-1:0] recip_y;
  wire [RECIP_E_W-1:0] recip_e;
  wire unused_gain_recip_valid;
  wire [PFD_RECIP_W-1:0] gain_recip_y;
  wire [RECIP_E_W-1:0] unused_gain_recip_e;

  pfd_slv_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (valid_s3),
      .in_d     (den_s3),
      .out_valid(recip_valid),
      .out_y    (recip_y),
      .out_e    (recip_e)
  );

  pfd_slv_recip u_gain_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (valid_s3),
      .in_d     (qn_s3),
      .out_valid(unused_gain_recip_valid),
      .out_y    (gain_recip_y),
      .out_e    (unused_gain_recip_e)
  );

  wire tag_ready;
  wire tag_valid;
  wire [TAG_W-1:0] tag_out;
  wire [$clog2(TAG_DEPTH):0] unused_tag_count;

  // the shared FIFO has no clear, so a flush pops it empty instead, one tag per flush cycle
  wire tag_pop = recip_valid || flush;

  generate
    if (PFD_FLUSH_CYCLES < TAG_DEPTH) begin : g_error_flush
      pfd_map_ctx_flush_shorter_than_tag_fifo u_error ();
    end
  endgenerate

  // the reciprocal holds at most three loads
  pfd_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_W)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_ready (tag_ready),
      .in_data  (tag_s3),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_out),
      .count    (unused_tag_count)
  );

  wire unused_tag_flags = tag_ready || tag_valid;

  wire [PFD_GAIN_W-1:0] tag_q0 = tag_out[0+:PFD_GAIN_W];
  wire [CODE_W-1:0] tag_qam_code = tag_out[PFD_GAIN_W+:CODE_W];
  wire tag_zero = tag_out[PFD_GAIN_W+CODE_W];
  wire [PFD_SHIFT_W-1:0] tag_sh = tag_out[PFD_GAIN_W+CODE_W+1+:PFD_SHIFT_W];
  wire tag_mode = tag_out[PFD_GAIN_W+CODE_W+1+PFD_SHIFT_W];
  wire [USER_W-1:0] user_new = tag_out[TAG_W-1-:USER_W];

  // QPSK scale C = rshr(K2R2 y, 17) and shift code
  wire [SCALE_PROD_W-1:0] scale_prod = K2R2 * {{(SCALE_PROD_W - PFD_RECIP_W) {1'b0}}, recip_y} +
      SCALE_HALF;
  wire [SCALE_SHIFT-1:0] unused_scale_fraction = scale_prod[SCALE_SHIFT-1:0];
  wire [CODE_W-1:0] code_new = CODE_BASE + {{(CODE_W - RECIP_E_W) {1'b0}}, recip_e} -
      {{(CODE_W - PFD_SHIFT_W) {1'b0}}, tag_sh};

  // 16-QAM scale Cu = rshr(K16R10 yq, 17)
  wire [QAM_PROD_W-1:0] qam_prod = K16R10 * {{(QAM_PROD_W - PFD_RECIP_W) {1'b0}}, gain_recip_y} +
      QAM_SCALE_HALF;
  wire [QAM_PROD_W-SCALE_W-1:0] unused_qam_prod = {
    qam_prod[QAM_PROD_W-1:SCALE_SHIFT+SCALE_W], qam_prod[SCALE_SHIFT-1:0]
  };
  wire [SCALE_W-1:0] scale_new = tag_mode ? qam_prod[SCALE_SHIFT+:SCALE_W] :
      scale_prod[SCALE_SHIFT+:SCALE_W];

  // one context per user
  reg [PFD_NU*SCALE_W-1:0] scale_q;
  reg [PFD_NU*CODE_W-1:0] code_q;
  reg [PFD_NU-1:0] zero_q;
  reg [PFD_NU-1:0] mode_q;
  integer user;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= {(PFD_NU * SCALE_W) {1'b0}};
      code_q  <= {(PFD_NU * CODE_W) {1'b0}};
      zero_q  <= {PFD_NU{1'b1}};
      mode_q  <= {PFD_NU{1'b0}};
    end else if (flush) begin
      scale_q <= {(PFD_NU * SCALE_W) {1'b0}};
      code_q  <= {(PFD_NU * CODE_W) {1'b0}};
      zero_q  <= {PFD_NU{1'b1}};
      mode_q  <= {PFD_NU{1'b0}};
    end else if (recip_valid) begin
      for (user = 0; user < PFD_NU; user = user + 1) begin
        if (user_new == user[USER_W-1:0]) begin
          scale_q[user*SCALE_W+:SCALE_W] <= scale_new;
          code_q[user*CODE_W+:CODE_W]    <= tag_mode ? tag_qam_code : code_new;
          zero_q[user]                   <= tag_zero;
          mode_q[user]                   <= tag_mode;
        end
      end
    end
  end

  // soft-symbol scale, two cycles behind the metric context
  reg bs_valid_b1;
  reg bs_valid_b2;
  reg [USER_W-1:0] bs_user_b1;
  reg [USER_W-1:0] bs_user_b2;
  reg [RECIP_E_W-1:0] bs_e_b1;
  reg [RECIP_E_W-1:0] bs_e_b2;
  reg [PFD_GAIN_W-1:0] bs_q0_b1;
  reg [TENTH_W-1:0] tenth_b1;
  reg [BS_PROD_W-1:0] bs_prod_b2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_valid_b1 <= 1'b0;
      bs_valid_b2 <= 1'b0;
    end else if (flush) begin
      bs_valid_b1 <= 1'b0;
      bs_valid_b2 <= 1'b0;
    end else begin
      bs_valid_b1 <= recip_valid;
      bs_valid_b2 <= bs_valid_b1;
    end
  end

  wire [TENTH_PROD_W-1:0] tenth_prod = K10TH * {{(TENTH_PROD_W - PFD_RECIP_W) {1'b0}}, recip_y} +
      TENTH_HALF;
  wire [TENTH_PROD_W-TENTH_W-1:0] unused_tenth = {
    tenth_prod[TENTH_PROD_W-1:TENTH_SHIFT+TENTH_W], tenth_prod[TENTH_SHIFT-1:0]
  };

  always @(posedge clk) begin
    if (recip_valid) begin
      tenth_b1   <= tenth_prod[TENTH_SHIFT+:TENTH_W];
      bs_q0_b1   <= tag_q0;
      bs_e_b1    <= recip_e;
      bs_user_b1 <= user_new;
    end
    if (bs_valid_b1) begin
      bs_prod_b2 <= bs_q0_b1 * tenth_b1;
      bs_e_b2    <= bs_e_b1;
      bs_user_b2 <= bs_user_b1;
    end
  end

  // rshr(p, e + 9) as ((p >> (e + 8)) + 1) >> 1, where e is at least E_MIN
  wire [BS_HALF_W-1:0] bs_half = bs_prod_b2[BS_PROD_W-1:BS_PRESHIFT] >> (bs_e_b2 - E_MIN);
  wire [BS_PRESHIFT-1:0] unused_bs_fraction = bs_prod_b2[BS_PRESHIFT-1:0];
  wire [BS_HALF_W:0] bs_rounded_twice = {1'b0, bs_half} + 1'b1;
  wire [BS_HALF_W-1:0] bs_rounded = bs_rounded_twice[BS_HALF_W:1];
  wire unused_bs_round = bs_rounded_twice[0];
  wire bs_over = |bs_rounded[BS_HALF_W-1:PFD_BS_W];
  wire [PFD_BS_W-1:0] bs_new = bs_over ? BS_MAX : bs_rounded[PFD_BS_W-1:0];

  reg [PFD_NU*PFD_BS_W-1:0] bs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_q <= {(PFD_NU * PFD_BS_W) {1'b0}};
    end else if (flush) begin
      bs_q <= {(PFD_NU * PFD_BS_W) {1'b0}};
    end else if (bs_valid_b2) begin
      for (user = 0; user < PFD_NU; user = user + 1) begin
        if (bs_user_b2 == user[USER_W-1:0]) begin
          bs_q[user*PFD_BS_W+:PFD_BS_W] <= bs_new;
        end
      end
    end
  end

  assign ctx_scale      = scale_q;
  assign ctx_code       = code_q;
  assign ctx_zero       = zero_q;
  assign ctx_mode       = mode_q;
  assign ctx_soft_scale = bs_q;

endmodule
