module pfd_slv_ldl_columns (
    clk,
    rst_n,
    flush,
    at,
    a11_k3,
    a22_k5,
    a33_k7,
    a10_k2,
    a20_k2,
    a10_k3,
    a20_k3,
    a30_k3,
    a21_k3,
    a31_k3,
    a20_k5,
    a30_k5,
    a32_k5,
    a30_k7,
    floor_k3,
    floor_k5,
    floor_k7,
    recip_y,
    recip_e,
    pivot_valid,
    pivots,
    pivot_clamped,
    l_out
);

  `include "pfd_defs.vh"

  localparam integer A_W = PFD_GAM_W;
  localparam integer C_W = PFD_C_W;
  localparam integer L_W = PFD_L_W;
  localparam integer D_W = PFD_GAM_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer FLOOR_W = PFD_FLOOR_W;
  localparam integer PROD_W = C_W + L_W + 1;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer LAST = 35;
  localparam signed [SUM_W-1:0] ROUND_DOWN = (1 << (PFD_L_FRAC - 1)) - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  // this part of the schedule reads only some of the offsets
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LAST:0] at;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [A_W-1:0] a11_k3;
  input wire [A_W-1:0] a22_k5;
  input wire [A_W-1:0] a33_k7;
  input wire [2*A_W-1:0] a10_k2;
  input wire [2*A_W-1:0] a20_k2;
  input wire [2*A_W-1:0] a10_k3;
  input wire [2*A_W-1:0] a20_k3;
  input wire [2*A_W-1:0] a30_k3;
  input wire [2*A_W-1:0] a21_k3;
  input wire [2*A_W-1:0] a31_k3;
  input wire [2*A_W-1:0] a20_k5;
  input wire [2*A_W-1:0] a30_k5;
  input wire [2*A_W-1:0] a32_k5;
  input wire [2*A_W-1:0] a30_k7;
  input wire [FLOOR_W-1:0] floor_k3;
  input wire [FLOOR_W-1:0] floor_k5;
  input wire [FLOOR_W-1:0] floor_k7;
  input wire [3*Y_W-1:0] recip_y;
  input wire [3*EXP_W-1:0] recip_e;
  output wire [3:1] pivot_valid;
  output wire [3*D_W-1:0] pivots;
  output wire [3:1] pivot_clamped;
  output wire [6*2*L_W-1:0] l_out;

  wire [Y_W-1:0] y0 = recip_y[0+:Y_W];
  wire [Y_W-1:0] y1 = recip_y[Y_W+:Y_W];
  wire [Y_W-1:0] y2 = recip_y[2*Y_W+:Y_W];
  wire [EXP_W-1:0] e0 = recip_e[0+:EXP_W];
  wire [EXP_W-1:0] e1 = recip_e[EXP_W+:EXP_W];
  wire [EXP_W-1:0] e2 = recip_e[2*EXP_W+:EXP_W];
  wire [D_W-1:0] d1;
  wire [D_W-1:0] d2;
  wire [D_W-1:0] d3;
  wire clamp1;
  wire clamp2;
  wire clamp3;

  assign pivots = {d3, d2, d1};
  assign pivot_clamped = {clamp3, clamp2, clamp1};

  // column 0 uses the entries of A as c[i][0]
  function [2*C_W-1:0] as_c;
    input [2*A_W-1:0] entry;
    begin
      as_c = {
        {(C_W - A_W) {entry[2*A_W-1]}},
        entry[2*A_W-1:A_W],
        {(C_W - A_W) {entry[A_W-1]}},
        entry[A_W-1:0]
      };
    end
  endfunction

  function signed [SUM_W-1:0] scaled_entry;
    input [A_W-1:0] entry;
    begin
      scaled_entry = {{(SUM_W - A_W - PFD_L_FRAC) {entry[A_W-1]}}, entry, {PFD_L_FRAC{1'b0}}};
    end
  endfunction

  function signed [SUM_W-1:0] widened;
    input [PROD_W-1:0] value;
    begin
      widened = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // column 0 factors l10, l20 and l30 at offsets 10 to 12
  wire [3*2*L_W-1:0] l_col0;
  wire [  2*A_W-1:0] col0_operand = at[10] ? a10_k2 : (at[11] ? a20_k2 : a30_k3);

  pfd_slv_lunit #(
      .ENTRIES(3)
  ) u_lunit0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(at[10] | at[11] | at[12]),
      .in_entry({at[12], at[11]}),
      .c       (as_c(col0_operand)),
      .y       (y0),
      .e       (e0),
      .l       (l_col0)
  );

  wire [2*L_W-1:0] l10_hold = l_col0[0+:2*L_W];

  // column 1 pivot from offset 12
  pfd_slv_pivot #(
      .TERMS(1)
  ) u_pivot1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (at[12]),
      .c        (as_c(a10_k3)),
      .l        (l10_hold),
      .a        (a11_k3),
      .floor    (floor_k3),
      .out_valid(pivot_valid[1]),
      .d        (d1),
      .clamped  (clamp1)
  );

  // column 1 update of c21 and c31 from A20 and A30 against l10
  wire [2*C_W-1:0] c1_operand = as_c(at[12] ? a20_k3 : a30_k3);
  wire signed [C_W-1:0] c1_re = c1_operand[C_W-1:0];
  wire signed [C_W-1:0] c1_im = c1_operand[2*C_W-1:C_W];
  wire signed [L_W-1:0] l10_re = l10_hold[L_W-1:0];
  wire signed [L_W-1:0] l10_im = l10_hold[2*L_W-1:L_W];
  reg signed [PROD_W-1:0] c1_prod_re;
  reg signed [PROD_W-1:0] c1_prod_im;

  always @(posedge clk) begin
    if (at[12] | at[13]) begin
      c1_prod_re <= c1_re * l10_re + c1_im * l10_im;
      c1_prod_im <= c1_im * l10_re - c1_re * l10_im;
    end
  end

  // base - rshr(sum, 12) in one adder, as base * 2^12 - sum + 2^11 - 1 followed by a floor shift
  wire [2*A_W-1:0] c1_base = at[13] ? a21_k3 : a31_k3;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] c1_total_re = scaled_entry(
      c1_base[A_W-1:0]
  ) - widened(
      c1_prod_re
  ) + ROUND_DOWN;
  wire signed [SUM_W-1:0] c1_total_im = scaled_entry(
      c1_base[2*A_W-1:A_W]
  ) - widened(
      c1_prod_im
  ) + ROUND_DOWN;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [C_W-1:0] c1_new_re;
  wire [C_W-1:0] c1_new_im;

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(C_W)
  ) u_c1_sat_re (
      .din (c1_total_re[SUM_W-1:PFD_L_FRAC]),
      .dout(c1_new_re)
  );

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(C_W)
  ) u_c1_sat_im (
      .din (c1_total_im[SUM_W-1:PFD_L_FRAC]),
      .dout(c1_new_im)
  );

  reg [2*C_W-1:0] c21_hold;
  reg [2*C_W-1:0] c31_hold;

  always @(posedge clk) begin
    if (at[13]) c21_hold <= {c1_new_im, c1_new_re};
    if (at[14]) c31_hold <= {c1_new_im, c1_new_re};
  end

  wire [4*C_W-1:0] c_col1_k4;
  wire [4*C_W-1:0] c_col1_k5;
  wire [2*C_W-1:0] c31_k7;

  pfd_slv_chain #(
      .WIDTH(4 * C_W),
      .LINKS(1)
  ) u_c_col1_k4 (
      .clk (clk),
      .load(at[15]),
      .din ({c31_hold, c21_hold}),
      .dout(c_col1_k4)
  );

  pfd_slv_chain #(
      .WIDTH(4 * C_W),
      .LINKS(1)
  ) u_c_col1_k5 (
      .clk (clk),
      .load(at[19]),
      .din (c_col1_k4),
      .dout(c_col1_k5)
  );

  pfd_slv_chain #(
      .WIDTH(2 * C_W),
      .LINKS(2)
  ) u_c31_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din (c_col1_k5[2*C_W+:2*C_W]),
      .dout(c31_k7)
  );

  wire [  2*C_W-1:0] c21_k5 = c_col1_k5[0+:2*C_W];
  wire [  2*C_W-1:0] c31_k5 = c_col1_k5[2*C_W+:2*C_W];

  // column 1 factors l21 and l31 at offsets 18 and 19
  wire [2*2*L_W-1:0] l_col1;

  pfd_slv_lunit #(
      .ENTRIES(2)
  ) u_lunit1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(at[18] | at[19]),
      .in_entry({1'b0, at[19]}),
      .c       (at[18] ? c_col1_k4[0+:2*C_W] : c_col1_k4[2*C_W+:2*C_W]),
      .y       (y1),
      .e       (e1),
      .l       (l_col1)
  );

  wire [  2*L_W-1:0] l21_hold = l_col1[0+:2*L_W];

  // column 0 results
  wire [3*2*L_W-1:0] l_col0_k5;
  wire [3*2*L_W-1:0] l_col0_k7;
  wire [3*2*L_W-1:0] l_col0_k9;

  pfd_slv_chain #(
      .WIDTH(3 * 2 * L_W),
      .LINKS(2)
  ) u_l_col0_k5 (
      .clk (clk),
      .load({at[19], at[15]}),
      .din (l_col0),
      .dout(l_col0_k5)
  );

  pfd_slv_chain #(
      .WIDTH(3 * 2 * L_W),
      .LINKS(2)
  ) u_l_col0_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din (l_col0_k5),
      .dout(l_col0_k7)
  );

  pfd_slv_chain #(
      .WIDTH(3 * 2 * L_W),
      .LINKS(2)
  ) u_l_col0_k9 (
      .clk (clk),
      .load({at[35], at[31]}),
      .din (l_col0_k7),
      .dout(l_col0_k9)
  );

  wire [2*L_W-1:0] l20_k5 = l_col0_k5[2*L_W+:2*L_W];
  wire [2*L_W-1:0] l30_k7 = l_col0_k7[4*L_W+:2*L_W];

  // column 2 pivot from offset 20
  pfd_slv_pivot #(
      .TERMS(2)
  ) u_pivot2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (at[20]),
      .c        ({c21_k5, as_c(a20_k5)}),
      .l        ({l21_hold, l20_k5}),
      .a        (a22_k5),
      .floor    (floor_k5),
      .out_valid(pivot_valid[2]),
      .d        (d2),
      .clamped  (clamp2)
  );

  // column 2 update of c32 from c31 l21 and A30 l20
  wire [2*C_W-1:0] c2_c = at[20] ? c31_k5 : as_c(a30_k5);
  wire [2*L_W-1:0] c2_l = at[20] ? l21_hold : l20_k5;
  wire signed [C_W-1:0] c2_c_re = c2_c[C_W-1:0];
  wire signed [C_W-1:0] c2_c_im = c2_c[2*C_W-1:C_W];
  wire signed [L_W-1:0] c2_l_re = c2_l[L_W-1:0];
  wire signed [L_W-1:0] c2_l_im = c2_l[2*L_W-1:L_W];
  reg signed [PROD_W-1:0] c2_prod_re;
  reg signed [PROD_W-1:0] c2_prod_im;
  reg signed [PROD_W-1:0] c2_first_re;
  reg signed [PROD_W-1:0] c2_first_im;

  always @(posedge clk) begin
    if (at[20] | at[21]) begin
      c2_prod_re <= c2_c_re * c2_l_re + c2_c_im * c2_l_im;
      c2_prod_im <= c2_c_im * c2_l_re - c2_c_re * c2_l_im;
    end
    if (at[21]) begin
      c2_first_re <= c2_prod_re;
      c2_first_im <= c2_prod_im;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] c2_total_re = scaled_entry(
      a32_k5[A_W-1:0]
  ) - widened(
      c2_first_re
  ) - widened(
      c2_prod_re
  ) + ROUND_DOWN;
  wire signed [SUM_W-1:0] c2_total_im = scaled_entry(
      a32_k5[2*A_W-1:A_W]
  ) - widened(
      c2_first_im
  ) - widened(
      c2_prod_im
  ) + ROUND_DOWN;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [C_W-1:0] c2_new_re;
  wire [C_W-1:0] c2_new_im;

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(C_W)
  ) u_c2_sat_re (
      .din (c2_total_re[SUM_W-1:PFD_L_FRAC]),
      .dout(c2_new_re)
  );

  pfd_slv_sat #(
      .IN_W (SUM_W - PFD_L_FRAC),
      .OUT_W(C_W)
  ) u_c2_sat_im (
      .din (c2_total_im[SUM_W-1:PFD_L_FRAC]),
      .dout(c2_new_im)
  );

  reg [2*C_W-1:0] c32_hold;

  always @(posedge clk) begin
    if (at[22]) c32_hold <= {c2_new_im, c2_new_re};
  end

  wire [2*C_W-1:0] c32_k6;
  wire [2*C_W-1:0] c32_k7;

  pfd_slv_chain #(
      .WIDTH(2 * C_W),
      .LINKS(1)
  ) u_c32_k6 (
      .clk (clk),
      .load(at[23]),
      .din (c32_hold),
      .dout(c32_k6)
  );

  pfd_slv_chain #(
      .WIDTH(2 * C_W),
      .LINKS(1)
  ) u_c32_k7 (
      .clk (clk),
      .load(at[27]),
      .din (c32_k6),
      .dout(c32_k7)
  );

  // column 2 factor l32 at offset 26
  wire [2*L_W-1:0] l32_hold;

  pfd_slv_lunit #(
      .ENTRIES(1)
  ) u_lunit2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .in_valid(at[26]),
      .in_entry(2'd0),
      .c       (c32_k6),
      .y       (y2),
      .e       (e2),
      .l       (l32_hold)
  );

  // column 1 results
  wire [2*2*L_W-1:0] l_col1_k7;
  wire [2*2*L_W-1:0] l_col1_k9;

  pfd_slv_chain #(
      .WIDTH(2 * 2 * L_W),
      .LINKS(2)
  ) u_l_col1_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din (l_col1),
      .dout(l_col1_k7)
  );

  pfd_slv_chain #(
      .WIDTH(2 * 2 * L_W),
      .LINKS(2)
  ) u_l_col1_k9 (
      .clk (clk),
      .load({at[35], at[31]}),
      .din (l_col1_k7),
      .dout(l_col1_k9)
  );

  wire [2*L_W-1:0] l31_k7 = l_col1_k7[2*L_W+:2*L_W];

  // column 3 pivot from offset 28
  pfd_slv_pivot #(
      .TERMS(3)
  ) u_pivot3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (at[28]),
      .c        ({c32_k7, c31_k7, as_c(a30_k7)}),
      .l        ({l32_hold, l31_k7, l30_k7}),
      .a        (a33_k7),
      .floor    (floor_k7),
      .out_valid(pivot_valid[3]),
      .d        (d3),
      .clamped  (clamp3)
  );

  wire [2*L_W-1:0] l32_k9;

  pfd_slv_chain #(
      .WIDTH(2 * L_W),
      .LINKS(2)
  ) u_l32_k9 (
      .clk (clk),
      .load({at[35], at[31]}),
      .din (l32_hold),
      .dout(l32_k9)
  );

  assign l_out = {l32_k9, l_col1_k9, l_col0_k9};

endmodule
