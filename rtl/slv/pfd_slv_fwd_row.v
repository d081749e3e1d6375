module pfd_slv_fwd_row #(
    parameter integer TERMS = 1
) (
    clk,
    l,
    w,
    h,
    w_new
);

  `include "pfd_defs.vh"

  localparam integer L_W = PFD_L_W;
  localparam integer W_W = PFD_YS_W;
  localparam integer EST_W = PFD_EST_W;
  localparam integer PROD_W = L_W + W_W + 1;
  localparam integer SUM_W = PROD_W + 3;
  localparam integer B_SHIFT = PFD_YS_FRAC + PFD_L_FRAC;
  localparam signed [SUM_W-1:0] ROUND_DOWN = (1 << (PFD_L_FRAC - 1)) - 1;

  input wire clk;
  input wire [TERMS*2*L_W-1:0] l;
  input wire [TERMS*2*W_W-1:0] w;
  input wire [2*EST_W-1:0] h;
  output wire [2*W_W-1:0] w_new;

  // l[i][k] w1[k]
  wire [TERMS*PROD_W-1:0] re_s1;
  wire [TERMS*PROD_W-1:0] im_s1;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire signed [L_W-1:0] l_re = l[2*L_W*term+:L_W];
      wire signed [L_W-1:0] l_im = l[2*L_W*term+L_W+:L_W];
      wire signed [W_W-1:0] w_re = w[2*W_W*term+:W_W];
      wire signed [W_W-1:0] w_im = w[2*W_W*term+W_W+:W_W];
      reg signed [PROD_W-1:0] product_re;
      reg signed [PROD_W-1:0] product_im;

      always @(posedge clk) begin
        product_re <= l_re * w_re - l_im * w_im;
        product_im <= l_re * w_im + l_im * w_re;
      end

      assign re_s1[PROD_W*term+:PROD_W] = product_re;
      assign im_s1[PROD_W*term+:PROD_W] = product_im;
    end
  endgenerate

  // b - rshr(sum, 12) with b = conj(h) << 8 in one adder, as the b term minus the products
  // plus 2^11 - 1 followed by a floor shift
  wire signed [EST_W-1:0] h_re = h[EST_W-1:0];
  wire signed [EST_W-1:0] h_im = h[2*EST_W-1:EST_W];
  // the floor shift drops the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] total_re;
  reg signed [SUM_W-1:0] total_im;
  /* verilator lint_on UNUSEDSIGNAL */
  integer index;

  always @(*) begin
    total_re = $signed({{(SUM_W - EST_W - B_SHIFT) {h_re[EST_W-1]}}, h_re, {B_SHIFT{1'b0}}}) +
        ROUND_DOWN;
    total_im = ROUND_DOWN -
        $signed({{(SUM_W - EST_W - B_SHIFT) {h_im[EST_W-1]}}, h_im, {B_SHIFT{1'b0}}});
    for (index = 0; index < TERMS; index = index + 1) begin
      total_re = total_re - {{(SUM_W - PROD_W) {re_s1[PROD_W*index+PROD_W-1]}},
                             re_s1[PROD_W*index+:PROD_W]};
      total_im = total_im - {{(SUM_W - PROD_W) {im_s1[PROD_W*index+PROD_W-1]}},
                             im_s1[PROD_W*index+:PROD_W]};
    end
  end

  wire [W_W-1:0] sat_re;
  wire [W_W-1:0] sat_im;

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(W_W)
  ) u_sat_re (
      .din (total_re[SUM_W-1:PFD_L_FRAC]),
      .dout(sat_re)
  );

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(W_W)
  ) u_sat_im (
      .din (total_im[SUM_W-1:PFD_L_FRAC]),
      .dout(sat_im)
  );

  reg [2*W_W-1:0] w_s2;

  always @(posedge clk) begin
    w_s2 <= {sat_im, sat_re};
  end

  assign w_new = w_s2;

endmodule
