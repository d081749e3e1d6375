module pfd_fft_cmul #(
    parameter integer WIDTH = 19,
    parameter integer CONJ  = 0
) (
    input  wire                    clk,
    input  wire                    in_valid,
    input  wire signed [WIDTH-1:0] x_re,
    input  wire signed [WIDTH-1:0] x_im,
    input  wire signed [     15:0] w_re,
    input  wire signed [     15:0] w_im,
    output reg signed  [WIDTH-1:0] y_re,
    output reg signed  [WIDTH-1:0] y_im
);

  // the data operand is cut into two or three parts of at most 13 bits, so that every
  // multiplier is at most 14 x 16 bits and closes in one cycle
  localparam integer TW_W = 16;
  localparam integer FRAC = 14;
  localparam integer PART_MAX = 13;
  localparam integer PARTS = (WIDTH + PART_MAX - 1) / PART_MAX;
  localparam integer PART_W = (WIDTH + PARTS - 1) / PARTS;
  localparam integer TOP_W = WIDTH - (PARTS - 1) * PART_W;
  localparam integer PROD_W = PART_W + 1 + TW_W;
  localparam integer SUM_W = WIDTH + TW_W + 4;
  localparam signed [SUM_W-1:0] ROUND = 1 << (FRAC - 1);

  // operands, the twiddle twice to halve its fan-out into the multipliers
  reg signed [WIDTH-1:0] x_re_s0;
  reg signed [WIDTH-1:0] x_im_s0;
  reg signed [ TW_W-1:0] w_re_for_re_s0;
  reg signed [ TW_W-1:0] w_im_for_re_s0;
  reg signed [ TW_W-1:0] w_re_for_im_s0;
  reg signed [ TW_W-1:0] w_im_for_im_s0;

  always @(posedge clk) begin
    if (in_valid) begin
      x_re_s0        <= x_re;
      x_im_s0        <= x_im;
      w_re_for_re_s0 <= w_re;
      w_im_for_re_s0 <= w_im;
      w_re_for_im_s0 <= w_re;
      w_im_for_im_s0 <= w_im;
    end
  end

  // partial products, without enables so that no mux sits at the end of a multiplier
  wire [PARTS*SUM_W-1:0] re_re_terms;
  wire [PARTS*SUM_W-1:0] im_im_terms;
  wire [PARTS*SUM_W-1:0] re_im_terms;
  wire [PARTS*SUM_W-1:0] im_re_terms;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      localparam integer OFFSET = part * PART_W;
      localparam integer HEAD_W = SUM_W - PROD_W - OFFSET;

      wire signed [  PART_W:0] x_re_part;
      wire signed [  PART_W:0] x_im_part;
      reg signed  [PROD_W-1:0] re_re_s1;
      reg signed  [PROD_W-1:0] im_im_s1;
      reg signed  [PROD_W-1:0] re_im_s1;
      reg signed  [PROD_W-1:0] im_re_s1;

      // the top part keeps the sign, the others are unsigned
      if (part == PARTS - 1) begin : g_top
        assign x_re_part = {{(PART_W + 1 - TOP_W) {x_re_s0[WIDTH-1]}}, x_re_s0[WIDTH-1:OFFSET]};
        assign x_im_part = {{(PART_W + 1 - TOP_W) {x_im_s0[WIDTH-1]}}, x_im_s0[WIDTH-1:OFFSET]};
      end else begin : g_low
        assign x_re_part = {1'b0, x_re_s0[OFFSET+:PART_W]};
        assign x_im_part = {1'b0, x_im_s0[OFFSET+:PART_W]};
      end

      always @(posedge clk) begin
        re_re_s1 <= x_re_part * w_re_for_re_s0;
        re_im_s1 <= x_re_part * w_im_for_re_s0;
        im_im_s1 <= x_im_part * w_im_for_im_s0;
        im_re_s1 <= x_im_part * w_re_for_im_s0;
      end

      if (OFFSET > 0) begin : g_shifted
        assign re_re_terms[part*SUM_W+:SUM_W] = {
          {HEAD_W{re_re_s1[PROD_W-1]}}, re_re_s1, {OFFSET{1'b0}}
        };
        assign im_im_terms[part*SUM_W+:SUM_W] = {
          {HEAD_W{im_im_s1[PROD_W-1]}}, im_im_s1, {OFFSET{1'b0}}
        };
        assign re_im_terms[part*SUM_W+:SUM_W] = {
          {HEAD_W{re_im_s1[PROD_W-1]}}, re_im_s1, {OFFSET{1'b0}}
        };
        assign im_re_terms[part*SUM_W+:SUM_W] = {
          {HEAD_W{im_re_s1[PROD_W-1]}}, im_re_s1, {OFFSET{1'b0}}
        };
      end else begin : g_unshifted
        assign re_re_terms[part*SUM_W+:SUM_W] = {{HEAD_W{re_re_s1[PROD_W-1]}}, re_re_s1};
        assign im_im_terms[part*SUM_W+:SUM_W] = {{HEAD_W{im_im_s1[PROD_W-1]}}, im_im_s1};
        assign re_im_terms[part*SUM_W+:SUM_W] = {{HEAD_W{re_im_s1[PROD_W-1]}}, re_im_s1};
        assign im_re_terms[part*SUM_W+:SUM_W] = {{HEAD_W{im_re_s1[PROD_W-1]}}, im_re_s1};
      end
    end
  endgenerate

  // sums with rounding as one expression, the conjugate flips the sign of w_im
  wire signed [SUM_W-1:0] rr[0:PARTS-1];
  wire signed [SUM_W-1:0] ii[0:PARTS-1];
  wire signed [SUM_W-1:0] ri[0:PARTS-1];
  wire signed [SUM_W-1:0] ir[0:PARTS-1];

  // the top bits only repeat the sign, because a twiddle never lengthens a vector past one guard bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sum_re;
  wire signed [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_term
      assign rr[part] = re_re_terms[part*SUM_W+:SUM_W];
      assign ii[part] = im_im_terms[part*SUM_W+:SUM_W];
      assign ri[part] = re_im_terms[part*SUM_W+:SUM_W];
      assign ir[part] = im_re_terms[part*SUM_W+:SUM_W];
    end

    if (PARTS == 2 && CONJ != 0) begin : g_two_conj
      assign sum_re = rr[0] + ii[0] + rr[1] + ii[1] + ROUND;
      assign sum_im = ir[0] - ri[0] + ir[1] - ri[1] + ROUND;
    end else if (PARTS == 2) begin : g_two
      assign sum_re = rr[0] - ii[0] + rr[1] - ii[1] + ROUND;
      assign sum_im = ri[0] + ir[0] + ri[1] + ir[1] + ROUND;
    end else if (PARTS == 3 && CONJ != 0) begin : g_three_conj
      assign sum_re = rr[0] + ii[0] + rr[1] + ii[1] + rr[2] + ii[2] + ROUND;
      assign sum_im = ir[0] - ri[0] + ir[1] - ri[1] + ir[2] - ri[2] + ROUND;
    end else if (PARTS == 3) begin : g_three
      assign sum_re = rr[0] - ii[0] + rr[1] - ii[1] + rr[2] - ii[2] + ROUND;
      assign sum_im = ri[0] + ir[0] + ri[1] + ir[1] + ri[2] + ir[2] + ROUND;
    end else begin : g_error
      pfd_fft_cmul_takes_two_or_three_parts u_error ();
    end
  endgenerate

  always @(posedge clk) begin
    y_re <= sum_re[FRAC+:WIDTH];
    y_im <= sum_im[FRAC+:WIDTH];
  end

endmodule
