module pfd_slv_lunit #(
    parameter integer ENTRIES = 1
) (
    clk,
    rst_n,
    flush,
    in_valid,
    in_entry,
    c,
    y,
    e,
    l
);

  `include "pfd_defs.vh"

  localparam integer C_W = PFD_C_W;
  localparam integer L_W = PFD_L_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer SHIFT_W = EXP_W + 1;
  localparam integer PROD_W = C_W + Y_W;
  localparam [SHIFT_W-1:0] FRAC_GAP = 5;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [1:0] in_entry;
  input wire [2*C_W-1:0] c;
  input wire [Y_W-1:0] y;
  input wire [EXP_W-1:0] e;
  output reg [ENTRIES*2*L_W-1:0] l;

  reg valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else if (flush) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  // c * y per part
  wire signed [C_W-1:0] c_re = c[C_W-1:0];
  wire signed [C_W-1:0] c_im = c[2*C_W-1:C_W];
  wire signed [Y_W:0] factor = {1'b0, y};
  reg signed [PROD_W-1:0] re_s1;
  reg signed [PROD_W-1:0] im_s1;
  reg [SHIFT_W-1:0] shift_s1;
  reg [1:0] entry_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      re_s1 <= c_re * factor;
      im_s1 <= c_im * factor;
      shift_s1 <= FRAC_GAP + {1'b0, e};
      entry_s1 <= in_entry;
    end
  end

  // l = sat(rshr(c y, 5 + e))
  wire [L_W-1:0] l_re;
  wire [L_W-1:0] l_im;

  pfd_slv_round #(
      .IN_W   (PROD_W),
      .SHIFT_W(SHIFT_W),
      .OUT_W  (L_W)
  ) u_round_re (
      .din  (re_s1),
      .shift(shift_s1),
      .dout (l_re)
  );

  pfd_slv_round #(
      .IN_W   (PROD_W),
      .SHIFT_W(SHIFT_W),
      .OUT_W  (L_W)
  ) u_round_im (
      .din  (im_s1),
      .shift(shift_s1),
      .dout (l_im)
  );

  // each entry holds until the next subcarrier
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (valid_s1 && entry_s1 == entry[1:0]) l[2*L_W*entry+:2*L_W] <= {l_im, l_re};
    end
  end

endmodule
