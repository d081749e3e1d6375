module pfd_slv_round #(
    parameter integer IN_W    = 40,
    parameter integer SHIFT_W = 5,
    parameter integer OUT_W   = 20
) (
    input  wire [   IN_W-1:0] din,
    input  wire [SHIFT_W-1:0] shift,
    output wire [  OUT_W-1:0] dout
);

  // sat(rshr(din, shift)) through a shift by shift - 1 and a final rounding bit
  wire signed [IN_W:0] doubled = {din, 1'b0};
  wire signed [IN_W:0] shifted = doubled >>> shift;
  // the last shift drops the lowest bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W:0] rounded = shifted + {{IN_W{1'b0}}, shift != {SHIFT_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  pfd_slv_sat #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_sat (
      .din (rounded[IN_W:1]),
      .dout(dout)
  );

endmodule
