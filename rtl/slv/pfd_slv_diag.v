module pfd_slv_diag (
    clk,
    w,
    y,
    e,
    w2
);

  `include "pfd_defs.vh"

  localparam integer W_W = PFD_YS_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer X_W = PFD_X_W;
  localparam integer EXP_W = 5;
  localparam integer PROD_W = W_W + Y_W;

  input wire clk;
  input wire [2*W_W-1:0] w;
  input wire [Y_W-1:0] y;
  input wire [EXP_W-1:0] e;
  output reg [2*X_W-1:0] w2;

  // w1 y
  wire signed [W_W-1:0] w_re = w[W_W-1:0];
  wire signed [W_W-1:0] w_im = w[2*W_W-1:W_W];
  wire signed [Y_W:0] factor = {1'b0, y};
  reg signed [PROD_W-1:0] re_s1;
  reg signed [PROD_W-1:0] im_s1;
  reg [EXP_W-1:0] shift_s1;

  always @(posedge clk) begin
    re_s1 <= w_re * factor;
    im_s1 <= w_im * factor;
    shift_s1 <= e + 1'b1;
  end

  // w2 = sat(rshr(w1 y, e + 1))
  wire [X_W-1:0] w2_re;
  wire [X_W-1:0] w2_im;

  pfd_slv_round #(
      .IN_W   (PROD_W),
      .SHIFT_W(EXP_W),
      .OUT_W  (X_W)
  ) u_round_re (
      .din  (re_s1),
      .shift(shift_s1),
      .dout (w2_re)
  );

  pfd_slv_round #(
      .IN_W   (PROD_W),
      .SHIFT_W(EXP_W),
      .OUT_W  (X_W)
  ) u_round_im (
      .din  (im_s1),
      .shift(shift_s1),
      .dout (w2_im)
  );

  always @(posedge clk) begin
    w2 <= {w2_im, w2_re};
  end

endmodule
