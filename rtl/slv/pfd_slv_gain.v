module pfd_slv_gain (
    clk,
    w,
    y,
    shift,
    t
);

  `include "pfd_defs.vh"

  localparam integer W_W = PFD_YS_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer SHIFT_W = 6;
  localparam integer ACC_W = PFD_GAIN_ACC_W;
  localparam integer SQUARE_W = 2 * W_W;
  localparam integer HALF_W = SQUARE_W / 2;
  localparam integer PART_W = HALF_W + Y_W;
  localparam integer PROD_W = SQUARE_W + Y_W;
  localparam integer TERM_W = ACC_W + 1;
  localparam integer SUM_W = ACC_W + 2;
  localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};

  input wire clk;
  input wire [PFD_NA*2*W_W-1:0] w;
  input wire [PFD_NA*Y_W-1:0] y;
  input wire [PFD_NA*SHIFT_W-1:0] shift;
  output reg [ACC_W-1:0] t;

  wire [PFD_NA*ACC_W-1:0] terms;

  genvar element;
  generate
    for (element = 0; element < PFD_NA; element = element + 1) begin : g_element
      wire signed [W_W-1:0] w_re = w[2*W_W*element+:W_W];
      wire signed [W_W-1:0] w_im = w[2*W_W*element+W_W+:W_W];
      wire [Y_W-1:0] factor = y[Y_W*element+:Y_W];
      wire [SHIFT_W-1:0] amount = shift[SHIFT_W*element+:SHIFT_W];

      // squares
      reg signed [SQUARE_W-1:0] re_square_s1;
      reg signed [SQUARE_W-1:0] im_square_s1;
      reg [SQUARE_W-1:0] norm_s2;

      always @(posedge clk) begin
        re_square_s1 <= w_re * w_re;
        im_square_s1 <= w_im * w_im;
        norm_s2 <= re_square_s1 + im_square_s1;
      end

      // |w1|^2 y in two halves
      reg [PART_W-1:0] high_s3;
      reg [PART_W-1:0] low_s3;
      reg [PROD_W-1:0] product_s4;

      always @(posedge clk) begin
        high_s3 <= norm_s2[SQUARE_W-1:HALF_W] * factor;
        low_s3 <= norm_s2[HALF_W-1:0] * factor;
        product_s4 <= {high_s3, {HALF_W{1'b0}}} + {{(PROD_W - PART_W) {1'b0}}, low_s3};
      end

      // rshr by e + r - 4, given here as the shift less one, saturated for the sum
      wire [PROD_W-1:0] shifted = product_s4 >> amount;
      wire high_bits = |shifted[PROD_W-1:TERM_W];
      // the rounding shift drops the lowest bit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TERM_W:0] rounded = {1'b0, shifted[TERM_W-1:0]} + {{TERM_W{1'b0}}, 1'b1};
      /* verilator lint_on UNUSEDSIGNAL */
      reg [ACC_W-1:0] term_s5;

      always @(posedge clk) begin
        term_s5 <= (high_bits || rounded[TERM_W]) ? ACC_MAX : rounded[ACC_W:1];
      end

      assign terms[ACC_W*element+:ACC_W] = term_s5;
    end
  endgenerate

  wire [SUM_W-1:0] sum = {2'b00, terms[0+:ACC_W]} + {2'b00, terms[ACC_W+:ACC_W]} +
      {2'b00, terms[2*ACC_W+:ACC_W]} + {2'b00, terms[3*ACC_W+:ACC_W]};

  always @(posedge clk) begin
    t <= (sum[SUM_W-1:ACC_W] != 2'b00) ? ACC_MAX : sum[ACC_W-1:0];
  end

endmodule
