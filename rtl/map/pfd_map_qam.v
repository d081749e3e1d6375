module pfd_map_qam (
    clk,
    rst_n,
    flush,
    in_valid,
    in_app,
    in_scale,
    out_valid,
    out_re,
    out_im,
    out_term,
    out_magnitude
);

  `include "pfd_defs.vh"

  localparam integer CODES = 16;
  localparam integer APP_W = 10;
  localparam integer INDEX_W = 6;
  localparam integer WEIGHT_W = 14;
  localparam integer CLASSES = 4;
  localparam integer CLASS_W = WEIGHT_W + 2;
  localparam integer SUM_W = WEIGHT_W + 4;
  localparam integer FIRST_W = PFD_GAM_W + 1;
  localparam integer ENERGY_W = WEIGHT_W + 7;
  localparam integer RECIP_E_W = 5;
  localparam integer STAGES = 10;

  // grid coordinate classes (kI + 3) / 2 and (kQ + 3) / 2 of code symbols 15 down to 0
  localparam [2*CODES-1:0] I_CLASS = 32'b11_00_10_01_01_10_00_11_01_10_00_11_11_00_10_01;
  localparam [2*CODES-1:0] Q_CLASS = 32'b10_10_11_11_10_10_11_11_00_00_01_01_00_00_01_01;

  // index i(c) = min(63, rshr(P(c) Bs, 13))
  localparam integer INDEX_PROD_W = APP_W + PFD_BS_W;
  localparam integer INDEX_SHIFT = 13;
  localparam [INDEX_PROD_W-1:0] INDEX_HALF = 1 << (INDEX_SHIFT - 1);

  // moments: W = NE S - NI^2 - NQ^2 and its scaled forms
  localparam integer ENERGY_PROD_W = ENERGY_W + SUM_W;
  localparam integer SQUARE_W = 2 * FIRST_W;
  localparam integer SPREAD_W = ENERGY_PROD_W - 1;
  localparam integer SPREAD_PROD_W = SPREAD_W + PFD_RECIP_W;
  localparam integer RATIO_W = ENERGY_W;
  localparam integer MEAN_SCALE_W = 17;
  localparam integer VAR_SCALE_W = 15;
  localparam integer MEAN_PROD_W = FIRST_W + MEAN_SCALE_W + 1;
  localparam integer TERM_PROD_W = RATIO_W + VAR_SCALE_W;
  localparam integer CONST_PROD_W = PFD_RECIP_W + 17;
  localparam [CONST_PROD_W-1:0] KR10 = {{(CONST_PROD_W - 17) {1'b0}}, PFD_KR10[16:0]};
  localparam [CONST_PROD_W-1:0] K10TH = {{(CONST_PROD_W - 17) {1'b0}}, PFD_K10TH[16:0]};
  localparam [CONST_PROD_W-1:0] MEAN_HALF = 1 << 15;
  localparam [CONST_PROD_W-1:0] TENTH_HALF = 1 << 19;

  // S lies in 8,192 to 131,072, so es lies in 14 to 18 and each shift below has five values
  localparam integer ES_MIN = 14;
  localparam [RECIP_E_W-1:0] ES_BASE = ES_MIN[RECIP_E_W-1:0];
  localparam integer RATIO_PRESHIFT = ES_MIN + 16;
  localparam integer MEAN_PRESHIFT = ES_MIN + 2;
  localparam integer TERM_PRESHIFT = ES_MIN + 1;
  localparam integer RATIO_HALF_W = SPREAD_PROD_W - RATIO_PRESHIFT;
  localparam integer MEAN_HALF_W = MEAN_PROD_W - MEAN_PRESHIFT;
  localparam integer TERM_HALF_W = TERM_PROD_W - TERM_PRESHIFT;
  localparam integer MAG_W = PFD_SV_W - 1;
  localparam [PFD_SV_W-1:0] TERM_MAX = PFD_VAR_ONE[PFD_SV_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [CODES*APP_W-1:0] in_app;
  input wire [PFD_BS_W-1:0] in_scale;
  output wire out_valid;
  output wire [PFD_SV_W-1:0] out_re;
  output wire [PFD_SV_W-1:0] out_im;
  output wire [PFD_SV_W-1:0] out_term;
  output wire [MAG_W-1:0] out_magnitude;

  reg [STAGES-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {STAGES{1'b0}};
    else if (flush) valid_q <= {STAGES{1'b0}};
    else valid_q <= {valid_q[STAGES-2:0], in_valid};
  end

  // stage 2: indices
  reg [CODES*INDEX_W-1:0] index_s2;

  genvar code;

  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_index
      wire [INDEX_PROD_W-1:0] product = in_app[code*APP_W+:APP_W] * in_scale + INDEX_HALF;
      wire over = |product[INDEX_PROD_W-1:INDEX_SHIFT+INDEX_W];
      wire [INDEX_SHIFT-1:0] unused_fraction = product[INDEX_SHIFT-1:0];

      always @(posedge clk) begin
        if (in_valid) begin
          index_s2[code*INDEX_W+:INDEX_W] <= over ? {INDEX_W{1'b1}} : product[INDEX_SHIFT+:INDEX_W];
        end
      end
    end
  endgenerate

  // stage 3: weights E[i(c)] summed per grid coordinate
  wire [CODES*WEIGHT_W-1:0] weight;

  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_weight
      pfd_map_exp_table u_table (
          .index(index_s2[code*INDEX_W+:INDEX_W]),
          .value(weight[code*WEIGHT_W+:WEIGHT_W])
      );
    end
  endgenerate

  reg [CLASS_W-1:0] class_i[0:CLASSES-1];
  reg [CLASS_W-1:0] class_q[0:CLASSES-1];
  reg [CLASS_W-1:0] class_i_s3[0:CLASSES-1];
  reg [CLASS_W-1:0] class_q_s3[0:CLASSES-1];
  integer member;
  integer group;

  always @(*) begin
    for (group = 0; group < CLASSES; group = group + 1) begin
      class_i[group] = {CLASS_W{1'b0}};
      class_q[group] = {CLASS_W{1'b0}};
      for (member = 0; member < CODES; member = member + 1) begin
        if (I_CLASS[2*member+:2] == group[1:0]) begin
          class_i[group] = class_i[group] + {2'b00, weight[member*WEIGHT_W+:WEIGHT_W]};
        end
        if (Q_CLASS[2*member+:2] == group[1:0]) begin
          class_q[group] = class_q[group] + {2'b00, weight[member*WEIGHT_W+:WEIGHT_W]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (valid_q[0]) begin
      for (group = 0; group < CLASSES; group = group + 1) begin
        class_i_s3[group] <= class_i[group];
        class_q_s3[group] <= class_q[group];
      end
    end
  end

  // stage 4: S, NI, NQ and NE
  wire [SUM_W-1:0] i_outer = {2'b00, class_i_s3[0]} + {2'b00, class_i_s3[3]};
  wire [SUM_W-1:0] i_inner = {2'b00, class_i_s3[1]} + {2'b00, class_i_s3[2]};
  wire [SUM_W-1:0] q_outer = {2'b00, class_q_s3[0]} + {2'b00, class_q_s3[3]};
  wire [SUM_W-1:0] q_inner = {2'b00, class_q_s3[1]} + {2'b00, class_q_s3[2]};
  wire signed [FIRST_W-1:0] i_far = $signed(
      {3'b000, class_i_s3[3]}
  ) - $signed(
      {3'b000, class_i_s3[0]}
  );
  wire signed [FIRST_W-1:0] i_near = $signed(
      {3'b000, class_i_s3[2]}
  ) - $signed(
      {3'b000, class_i_s3[1]}
  );
  wire signed [FIRST_W-1:0] q_far = $signed(
      {3'b000, class_q_s3[3]}
  ) - $signed(
      {3'b000, class_q_s3[0]}
  );
  wire signed [FIRST_W-1:0] q_near = $signed(
      {3'b000, class_q_s3[2]}
  ) - $signed(
      {3'b000, class_q_s3[1]}
  );
  wire signed [FIRST_W-1:0] i_first = (i_far <<< 1) + i_far + i_near;
  wire signed [FIRST_W-1:0] q_first = (q_far <<< 1) + q_far + q_near;
  wire [ENERGY_W-1:0] outer = {3'b000, i_outer} + {3'b000, q_outer};
  wire [ENERGY_W-1:0] inner = {3'b000, i_inner} + {3'b000, q_inner};

  reg [SUM_W-1:0] sum_s4;
  reg signed [FIRST_W-1:0] first_i_s4;
  reg signed [FIRST_W-1:0] first_q_s4;
  reg [ENERGY_W-1:0] energy_s4;

  always @(posedge clk) begin
    if (valid_q[1]) begin
      sum_s4     <= i_outer + i_inner;
      first_i_s4 <= i_first;
      first_q_s4 <= q_first;
      energy_s4  <= (outer << 3) + outer + inner;
    end
  end

  // reciprocal of S, ready at stage 7
  wire unused_recip_valid;
  wire [PFD_RECIP_W-1:0] recip_y;
  wire [RECIP_E_W-1:0] recip_e;

  pfd_slv_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (valid_q[2]),
      .in_d     (sum_s4),
      .out_valid(unused_recip_valid),
      .out_y    (recip_y),
      .out_e    (recip_e)
  );

  // stages 5 to 7: W, while the reciprocal runs
  reg [ENERGY_PROD_W-1:0] energy_prod_s5;
  reg signed [SQUARE_W-1:0] square_i_s5;
  reg signed [SQUARE_W-1:0] square_q_s5;
  reg signed [FIRST_W-1:0] first_i_s5;
  reg signed [FIRST_W-1:0] first_q_s5;
  reg [SPREAD_W-1:0] spread_s6;
  reg signed [FIRST_W-1:0] first_i_s6;
  reg signed [FIRST_W-1:0] first_q_s6;
  reg [SPREAD_W-1:0] spread_s7;
  reg signed [FIRST_W-1:0] first_i_s7;
  reg signed [FIRST_W-1:0] first_q_s7;

  // W is never negative, and it stays below NE S
  wire [ENERGY_PROD_W-1:0] spread = energy_prod_s5 - {1'b0, square_i_s5} - {1'b0, square_q_s5};
  wire unused_spread_sign = spread[ENERGY_PROD_W-1];

  always @(posedge clk) begin
    if (valid_q[2]) begin
      energy_prod_s5 <= energy_s4 * sum_s4;
      square_i_s5    <= first_i_s4 * first_i_s4;
      square_q_s5    <= first_q_s4 * first_q_s4;
      first_i_s5     <= first_i_s4;
      first_q_s5     <= first_q_s4;
    end
    if (valid_q[3]) begin
      spread_s6  <= spread[SPREAD_W-1:0];
      first_i_s6 <= first_i_s5;
      first_q_s6 <= first_q_s5;
    end
    if (valid_q[4]) begin
      spread_s7  <= spread_s6;
      first_i_s7 <= first_i_s6;
      first_q_s7 <= first_q_s6;
    end
  end

  // stage 8: W ys, Cm = rshr(ys KR10, 16) and Cv = rshr(ys K10TH, 20)
  wire [CONST_PROD_W-1:0] recip_wide = {{(CONST_PROD_W - PFD_RECIP_W) {1'b0}}, recip_y};
  wire [CONST_PROD_W-1:0] mean_scale_prod = KR10 * recip_wide + MEAN_HALF;
  wire [CONST_PROD_W-1:0] var_scale_prod = K10TH * recip_wide + TENTH_HALF;
  wire [CONST_PROD_W-MEAN_SCALE_W-1:0] unused_mean_scale = {
    mean_scale_prod[CONST_PROD_W-1:16+MEAN_SCALE_W], mean_scale_prod[15:0]
  };
  wire [CONST_PROD_W-VAR_SCALE_W-1:0] unused_var_scale = {
    var_scale_prod[CONST_PROD_W-1:20+VAR_SCALE_W], var_scale_prod[19:0]
  };

  reg [SPREAD_PROD_W-1:0] spread_prod_s8;
  reg [MEAN_SCALE_W-1:0] mean_scale_s8;
  reg [VAR_SCALE_W-1:0] var_scale_s8;
  reg [RECIP_E_W-1:0] shift_s8;
  reg signed [FIRST_W-1:0] first_i_s8;
  reg signed [FIRST_W-1:0] first_q_s8;

  always @(posedge clk) begin
    if (valid_q[5]) begin
      spread_prod_s8 <= spread_s7 * recip_y;
      mean_scale_s8  <= mean_scale_prod[16+:MEAN_SCALE_W];
      var_scale_s8   <= var_scale_prod[20+:VAR_SCALE_W];
      shift_s8       <= recip_e - ES_BASE;
      first_i_s8     <= first_i_s7;
      first_q_s8     <= first_q_s7;
    end
  end

  // stage 9: W1 = rshr(W ys, es + 17), NI Cm and NQ Cm
  wire [RATIO_HALF_W-1:0] ratio_half = spread_prod_s8[SPREAD_PROD_W-1:RATIO_PRESHIFT] >> shift_s8;
  wire [RATIO_PRESHIFT-1:0] unused_ratio_fraction = spread_prod_s8[RATIO_PRESHIFT-1:0];
  wire [RATIO_HALF_W:0] ratio_rounded = {1'b0, ratio_half} + 1'b1;
  wire [RATIO_HALF_W-RATIO_W:0] unused_ratio_bits = {
    ratio_rounded[RATIO_HALF_W:RATIO_W+1], ratio_rounded[0]
  };
  wire signed [MEAN_SCALE_W:0] mean_scale = {1'b0, mean_scale_s8};

  reg [RATIO_W-1:0] ratio_s9;
  reg [VAR_SCALE_W-1:0] var_scale_s9;
  reg [RECIP_E_W-1:0] shift_s9;
  reg signed [MEAN_PROD_W-1:0] mean_i_s9;
  reg signed [MEAN_PROD_W-1:0] mean_q_s9;

  always @(posedge clk) begin
    if (valid_q[6]) begin
      ratio_s9     <= ratio_rounded[1+:RATIO_W];
      var_scale_s9 <= var_scale_s8;
      shift_s9     <= shift_s8;
      mean_i_s9    <= first_i_s8 * mean_scale;
      mean_q_s9    <= first_q_s8 * mean_scale;
    end
  end

  // stage 10: sv = rshr(N Cm, es + 3) and W1 Cv
  wire signed [MEAN_HALF_W-1:0] mean_i_half = $signed(
      mean_i_s9[MEAN_PROD_W-1:MEAN_PRESHIFT]
  ) >>> shift_s9;
  wire signed [MEAN_HALF_W-1:0] mean_q_half = $signed(
      mean_q_s9[MEAN_PROD_W-1:MEAN_PRESHIFT]
  ) >>> shift_s9;
  wire [MEAN_PRESHIFT-1:0] unused_mean_i_fraction = mean_i_s9[MEAN_PRESHIFT-1:0];
  wire [MEAN_PRESHIFT-1:0] unused_mean_q_fraction = mean_q_s9[MEAN_PRESHIFT-1:0];
  wire [MEAN_HALF_W-1:0] mean_i_rounded = mean_i_half + 1'b1;
  wire [MEAN_HALF_W-1:0] mean_q_rounded = mean_q_half + 1'b1;
  wire [2*(MEAN_HALF_W-PFD_SV_W)-1:0] unused_mean_high = {
    mean_i_rounded[MEAN_HALF_W-1:PFD_SV_W+1],
    mean_i_rounded[0],
    mean_q_rounded[MEAN_HALF_W-1:PFD_SV_W+1],
    mean_q_rounded[0]
  };

  reg [TERM_PROD_W-1:0] term_prod_s10;
  reg [RECIP_E_W-1:0] shift_s10;
  reg signed [PFD_SV_W-1:0] re_s10;
  reg signed [PFD_SV_W-1:0] im_s10;

  always @(posedge clk) begin
    if (valid_q[7]) begin
      term_prod_s10 <= ratio_s9 * var_scale_s9;
      shift_s10     <= shift_s9;
      re_s10        <= mean_i_rounded[1+:PFD_SV_W];
      im_s10        <= mean_q_rounded[1+:PFD_SV_W];
    end
  end

  // stage 11: v = min(rshr(W1 Cv, es + 2), Es) and the larger magnitude of sv
  wire [TERM_HALF_W-1:0] term_half = term_prod_s10[TERM_PROD_W-1:TERM_PRESHIFT] >> shift_s10;
  wire [TERM_PRESHIFT-1:0] unused_term_fraction = term_prod_s10[TERM_PRESHIFT-1:0];
  wire [TERM_HALF_W:0] term_rounded = {1'b0, term_half} + 1'b1;
  wire unused_term_round = term_rounded[0];
  wire term_over = term_rounded[TERM_HALF_W:1] > {{(TERM_HALF_W - PFD_SV_W) {1'b0}}, TERM_MAX};
  wire [PFD_SV_W-1:0] term = term_over ? TERM_MAX : term_rounded[1+:PFD_SV_W];

  wire [PFD_SV_W-1:0] re_abs = re_s10[PFD_SV_W-1] ? (~re_s10 + 1'b1) : re_s10;
  wire [PFD_SV_W-1:0] im_abs = im_s10[PFD_SV_W-1] ? (~im_s10 + 1'b1) : im_s10;
  wire unused_abs_high = re_abs[PFD_SV_W-1] || im_abs[PFD_SV_W-1];

  reg [PFD_SV_W-1:0] re_s11;
  reg [PFD_SV_W-1:0] im_s11;
  reg [PFD_SV_W-1:0] term_s11;
  reg [MAG_W-1:0] magnitude_s11;

  always @(posedge clk) begin
    if (valid_q[8]) begin
      re_s11        <= re_s10;
      im_s11        <= im_s10;
      term_s11      <= term;
      magnitude_s11 <= (re_abs > im_abs) ? re_abs[MAG_W-1:0] : im_abs[MAG_W-1:0];
    end
  end

  assign out_valid     = valid_q[STAGES-1];
  assign out_re        = re_s11;
  assign out_im        = im_s11;
  assign out_term      = term_s11;
  assign out_magnitude = magnitude_s11;

endmodule
