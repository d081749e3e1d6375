module pfd_slv_sat #(
    parameter integer IN_W  = 32,
    parameter integer OUT_W = 16
) (
    input  wire [ IN_W-1:0] din,
    output wire [OUT_W-1:0] dout
);

  wire sign = din[IN_W-1];
  wire fits = (&din[IN_W-1:OUT_W-1]) | ~(|din[IN_W-1:OUT_W-1]);

  assign dout = fits ? din[OUT_W-1:0] : {sign, {(OUT_W - 1) {~sign}}};

endmodule
