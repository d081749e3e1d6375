module pfd_slv_pivot #(
    parameter integer TERMS = 1
) (
    clk,
    rst_n,
    flush,
    in_valid,
    c,
    l,
    a,
    floor,
    out_valid,
    d,
    clamped
);

  `include "pfd_defs.vh"

  localparam integer A_W = PFD_GAM_W;
  localparam integer C_W = PFD_C_W;
  localparam integer L_W = PFD_L_W;
  localparam integer D_W = PFD_GAM_W;
  localparam integer FLOOR_W = PFD_FLOOR_W;
  localparam integer PROD_W = C_W + L_W + 1;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer DIFF_W = SUM_W - PFD_L_FRAC + 1;
  localparam signed [SUM_W-1:0] ROUND = 1 << (PFD_L_FRAC - 1);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [TERMS*2*C_W-1:0] c;
  input wire [TERMS*2*L_W-1:0] l;
  input wire [A_W-1:0] a;
  input wire [FLOOR_W-1:0] floor;
  output reg out_valid;
  output reg [D_W-1:0] d;
  output reg clamped;

  reg valid_s1;
  reg valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else if (flush) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      out_valid <= valid_s2;
    end
  end

  // Re(c conj(l)) per term
  wire [TERMS*PROD_W-1:0] products_s1;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire signed [C_W-1:0] c_re = c[2*C_W*term+:C_W];
      wire signed [C_W-1:0] c_im = c[2*C_W*term+C_W+:C_W];
      wire signed [L_W-1:0] l_re = l[2*L_W*term+:L_W];
      wire signed [L_W-1:0] l_im = l[2*L_W*term+L_W+:L_W];
      reg signed [PROD_W-1:0] product_s1;

      always @(posedge clk) begin
        if (in_valid) product_s1 <= c_re * l_re + c_im * l_im;
      end

      assign products_s1[PROD_W*term+:PROD_W] = product_s1;
    end
  endgenerate

  // exact sum with the rounding constant
  reg signed [SUM_W-1:0] total;
  integer index;

  always @(*) begin
    total = ROUND;
    for (index = 0; index < TERMS; index = index + 1) begin
      total = total + {{(SUM_W - PROD_W) {products_s1[PROD_W*index+PROD_W-1]}},
                       products_s1[PROD_W*index+:PROD_W]};
    end
  end

  // only the rounded sum is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [SUM_W-1:0] sum_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (valid_s1) sum_s2 <= total;
  end

  // pivot and clamp against the floor
  wire signed [DIFF_W-1:0] a_wide = {{(DIFF_W - A_W) {a[A_W-1]}}, a};
  wire signed [DIFF_W-1:0] correction = {sum_s2[SUM_W-1], sum_s2[SUM_W-1:PFD_L_FRAC]};
  wire signed [DIFF_W-1:0] pivot = a_wide - correction;
  wire low = pivot < $signed({{(DIFF_W - FLOOR_W) {1'b0}}, floor});

  always @(posedge clk) begin
    if (valid_s2) begin
      d <= low ? {{(D_W - FLOOR_W) {1'b0}}, floor} : pivot[D_W-1:0];
      clamped <= low;
    end
  end

endmodule
