module pfd_slv_back_row #(
    parameter integer TERMS = 1
) (
    clk,
    l,
    x,
    w2,
    x_new
);

  `include "pfd_defs.vh"

  localparam integer L_W = PFD_L_W;
  localparam integer X_W = PFD_X_W;
  localparam integer LOW_W = 14;
  localparam integer HIGH_W = X_W - LOW_W;
  localparam integer HIGH_PROD_W = L_W + HIGH_W + 1;
  localparam integer LOW_PROD_W = L_W + LOW_W + 2;
  localparam integer PROD_W = HIGH_PROD_W + LOW_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam signed [SUM_W-1:0] ROUND_DOWN = (1 << (PFD_L_FRAC - 1)) - 1;

  input wire clk;
  input wire [TERMS*2*L_W-1:0] l;
  input wire [TERMS*2*X_W-1:0] x;
  input wire [2*X_W-1:0] w2;
  output wire [2*X_W-1:0] x_new;

  // conj(l[k][i]) x[k], with x split so that each multiply stays narrow
  wire [TERMS*PROD_W-1:0] re_s2;
  wire [TERMS*PROD_W-1:0] im_s2;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire signed [L_W-1:0] l_re = l[2*L_W*term+:L_W];
      wire signed [L_W-1:0] l_im = l[2*L_W*term+L_W+:L_W];
      wire [X_W-1:0] x_re = x[2*X_W*term+:X_W];
      wire [X_W-1:0] x_im = x[2*X_W*term+X_W+:X_W];
      wire signed [HIGH_W-1:0] x_re_high = x_re[X_W-1:LOW_W];
      wire signed [HIGH_W-1:0] x_im_high = x_im[X_W-1:LOW_W];
      wire signed [LOW_W:0] x_re_low = {1'b0, x_re[LOW_W-1:0]};
      wire signed [LOW_W:0] x_im_low = {1'b0, x_im[LOW_W-1:0]};
      reg signed [HIGH_PROD_W-1:0] re_high_s1;
      reg signed [HIGH_PROD_W-1:0] im_high_s1;
      reg signed [LOW_PROD_W-1:0] re_low_s1;
      reg signed [LOW_PROD_W-1:0] im_low_s1;
      reg signed [PROD_W-1:0] re_prod_s2;
      reg signed [PROD_W-1:0] im_prod_s2;

      always @(posedge clk) begin
        re_high_s1 <= l_re * x_re_high + l_im * x_im_high;
        im_high_s1 <= l_re * x_im_high - l_im * x_re_high;
        re_low_s1  <= l_re * x_re_low + l_im * x_im_low;
        im_low_s1  <= l_re * x_im_low - l_im * x_re_low;
      end

      always @(posedge clk) begin
        re_prod_s2 <= {re_high_s1, {LOW_W{1'b0}}} +
            {{(PROD_W - LOW_PROD_W) {re_low_s1[LOW_PROD_W-1]}}, re_low_s1};
        im_prod_s2 <= {im_high_s1, {LOW_W{1'b0}}} +
            {{(PROD_W - LOW_PROD_W) {im_low_s1[LOW_PROD_W-1]}}, im_low_s1};
      end

      assign re_s2[PROD_W*term+:PROD_W] = re_prod_s2;
      assign im_s2[PROD_W*term+:PROD_W] = im_prod_s2;
    end
  endgenerate

  // w2 - rshr(sum, 12) in one adder
  wire signed [X_W-1:0] w2_re = w2[X_W-1:0];
  wire signed [X_W-1:0] w2_im = w2[2*X_W-1:X_W];
  // the floor shift drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] total_re;
  reg signed [SUM_W-1:0] total_im;
  /* verilator lint_on UNUSEDSIGNAL */
  integer index;

  always @(*) begin
    total_re = $signed({{(SUM_W - X_W - PFD_L_FRAC) {w2_re[X_W-1]}}, w2_re, {PFD_L_FRAC{1'b0}}}) +
        ROUND_DOWN;
    total_im = $signed({{(SUM_W - X_W - PFD_L_FRAC) {w2_im[X_W-1]}}, w2_im, {PFD_L_FRAC{1'b0}}}) +
        ROUND_DOWN;
    for (index = 0; index < TERMS; index = index + 1) begin
      total_re = total_re - {{(SUM_W - PROD_W) {re_s2[PROD_W*index+PROD_W-1]}},
                             re_s2[PROD_W*index+:PROD_W]};
      total_im = total_im - {{(SUM_W - PROD_W) {im_s2[PROD_W*index+PROD_W-1]}},
                             im_s2[PROD_W*index+:PROD_W]};
    end
  end

  wire [X_W-1:0] sat_re;
  wire [X_W-1:0] sat_im;

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(X_W)
  ) u_sat_re (
      .din (total_re[SUM_W-1:PFD_L_FRAC]),
      .dout(sat_re)
  );

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(X_W)
  ) u_sat_im (
      .din (total_im[SUM_W-1:PFD_L_FRAC]),
      .dout(sat_im)
  );

  reg [2*X_W-1:0] x_s3;

  always @(posedge clk) begin
    x_s3 <= {sat_im, sat_re};
  end

  assign x_new = x_s3;

endmodule
