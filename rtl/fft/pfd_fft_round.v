module pfd_fft_round #(
    parameter integer IN_W  = 27,
    parameter integer OUT_W = 16,
    parameter integer SHIFT = 6
) (
    value,
    rounded
);

  input wire [IN_W-1:0] value;
  output wire [OUT_W-1:0] rounded;

  localparam integer QUOTIENT_W = IN_W + 1 - SHIFT;
  localparam integer HEAD_W = QUOTIENT_W - OUT_W + 1;
  localparam [IN_W:0] ROUND = 1 << (SHIFT - 1);

  // the low bits fall away with the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUOTIENT_W-1:0] quotient;
  wire fits;

  assign sum = {value[IN_W-1], value} + ROUND;
  assign quotient = sum[IN_W:SHIFT];
  assign fits = (quotient[QUOTIENT_W-1:OUT_W-1] == {HEAD_W{1'b0}}) ||
      (quotient[QUOTIENT_W-1:OUT_W-1] == {HEAD_W{1'b1}});
  assign rounded = fits ? quotient[OUT_W-1:0] :
      {quotient[QUOTIENT_W-1], {(OUT_W - 1) {!quotient[QUOTIENT_W-1]}}};

endmodule
