module pfd_slv_solve (
    clk,
    rst_n,
    flush,
    start,
    h,
    l_in,
    y_in,
    e_in,
    r_in,
    x_valid,
    x_pair,
    x_data,
    gain_valid,
    gain_pair,
    gain_t
);

  `include "pfd_defs.vh"

  localparam integer EST_W = PFD_EST_W;
  localparam integer L_W = PFD_L_W;
  localparam integer W_W = PFD_YS_W;
  localparam integer X_W = PFD_X_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer NORM_W = PFD_NORM_W;
  localparam integer SHIFT_W = 6;
  localparam integer ACC_W = PFD_GAIN_ACC_W;
  localparam integer LANES = 2;
  localparam integer H_USER_W = PFD_NA * 2 * EST_W;
  localparam integer X_USER_W = PFD_NA * 2 * X_W;
  localparam integer L_BUS_W = 6 * 2 * L_W;
  localparam integer LAST = 17;
  localparam integer GAIN_STAGE = 12;
  localparam [SHIFT_W-1:0] GAIN_BIAS = 5;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [PFD_H_BUS_W-1:0] h;
  input wire [L_BUS_W-1:0] l_in;
  input wire [PFD_NA*Y_W-1:0] y_in;
  input wire [PFD_NA*EXP_W-1:0] e_in;
  input wire [NORM_W-1:0] r_in;
  output wire x_valid;
  output wire [1:0] x_pair;
  output wire [LANES*X_USER_W-1:0] x_data;
  output wire gain_valid;
  output wire [1:0] gain_pair;
  output wire [LANES*ACC_W-1:0] gain_t;

  // pair sequence, with users 2q and 2q + 1 entering at offset q
  reg [LAST:1] valid_q;
  reg [2*LAST+1:2] pair_q;
  reg [15:1] st;
  wire [15:0] at = {st, start};
  wire active_s0 = start | st[1] | st[2] | st[3];

  // the pair count rests at zero, where each start finds it
  reg [1:0] pair_s0;
  wire [2*LAST+1:0] pairs = {pair_q, pair_s0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st <= 15'd0;
      valid_q <= {LAST{1'b0}};
      pair_q <= {(2 * LAST) {1'b0}};
      pair_s0 <= 2'd0;
    end else if (flush) begin
      st <= 15'd0;
      valid_q <= {LAST{1'b0}};
      pair_q <= {(2 * LAST) {1'b0}};
      pair_s0 <= 2'd0;
    end else begin
      st <= at[14:0];
      valid_q <= {valid_q[LAST-1:1], active_s0};
      pair_q <= pairs[2*LAST-1:0];
      if (start || pair_s0 != 2'd0) pair_s0 <= pair_s0 + 2'd1;
    end
  end

  function [1:0] pair_at;
    input [2*LAST+1:0] all_pairs;
    input integer stage;
    begin
      pair_at = all_pairs[2*stage+:2];
    end
  endfunction

  // per-subcarrier values, link m valid at offsets 4m to 4m + 3
  localparam integer LINK1_W = L_BUS_W + PFD_NA * (Y_W + EXP_W) + NORM_W;
  localparam integer LINK2_W = L_BUS_W + PFD_NA * (Y_W + EXP_W + SHIFT_W);
  localparam integer LINK3_W = 5 * 2 * L_W + PFD_NA * SHIFT_W;
  localparam integer LINK4_W = 3 * 2 * L_W;

  wire [LINK1_W-1:0] link1;
  wire [LINK2_W-1:0] link2;
  wire [LINK3_W-1:0] link3;
  wire [LINK4_W-1:0] link4;

  pfd_slv_chain #(
      .WIDTH(LINK1_W),
      .LINKS(1)
  ) u_link1 (
      .clk (clk),
      .load(at[3]),
      .din ({r_in, e_in, y_in, l_in}),
      .dout(link1)
  );

  wire [L_BUS_W-1:0] l_k1 = link1[0+:L_BUS_W];
  wire [PFD_NA*Y_W-1:0] y_k1 = link1[L_BUS_W+:PFD_NA*Y_W];
  wire [PFD_NA*EXP_W-1:0] e_k1 = link1[L_BUS_W+PFD_NA*Y_W+:PFD_NA*EXP_W];
  wire [NORM_W-1:0] r_k1 = link1[LINK1_W-1-:NORM_W];

  // gain shift less one, e + r - 5
  wire [PFD_NA*SHIFT_W-1:0] gain_shift_k1;

  genvar element;
  generate
    for (element = 0; element < PFD_NA; element = element + 1) begin : g_shift
      assign gain_shift_k1[SHIFT_W*element+:SHIFT_W] =
          {1'b0, e_k1[EXP_W*element+:EXP_W]} + r_k1 - GAIN_BIAS;
    end
  endgenerate

  pfd_slv_chain #(
      .WIDTH(LINK2_W),
      .LINKS(1)
  ) u_link2 (
      .clk (clk),
      .load(at[7]),
      .din ({gain_shift_k1, e_k1, y_k1, l_k1}),
      .dout(link2)
  );

  wire [L_BUS_W-1:0] l_k2 = link2[0+:L_BUS_W];
  wire [PFD_NA*Y_W-1:0] y_k2 = link2[L_BUS_W+:PFD_NA*Y_W];
  wire [PFD_NA*EXP_W-1:0] e_k2 = link2[L_BUS_W+PFD_NA*Y_W+:PFD_NA*EXP_W];
  wire [PFD_NA*SHIFT_W-1:0] gain_shift_k2 = link2[LINK2_W-1-:PFD_NA*SHIFT_W];

  pfd_slv_chain #(
      .WIDTH(LINK3_W),
      .LINKS(1)
  ) u_link3 (
      .clk (clk),
      .load(at[11]),
      .din ({gain_shift_k2, l_k2[0+:5*2*L_W]}),
      .dout(link3)
  );

  wire [5*2*L_W-1:0] l_k3 = link3[0+:5*2*L_W];
  wire [PFD_NA*SHIFT_W-1:0] gain_shift_k3 = link3[5*2*L_W+:PFD_NA*SHIFT_W];

  pfd_slv_chain #(
      .WIDTH(LINK4_W),
      .LINKS(1)
  ) u_link4 (
      .clk (clk),
      .load(at[15]),
      .din (l_k3[0+:3*2*L_W]),
      .dout(link4)
  );

  // factors of L from bit 0, in the order l10 l20 l30 l21 l31 l32
  localparam integer L10 = 0;
  localparam integer L20 = 1;
  localparam integer L30 = 2;
  localparam integer L21 = 3;
  localparam integer L31 = 4;
  localparam integer L32 = 5;

  function [2*L_W-1:0] l_of;
    input [L_BUS_W-1:0] bus;
    input integer index;
    begin
      l_of = bus[2*L_W*index+:2*L_W];
    end
  endfunction

  // operands are picked a cycle ahead from the link that holds that cycle, so that no select
  // sits in front of the multipliers
  wire [1:0] pair_s1 = pair_at(pairs, 1);
  wire [1:0] pair_s3 = pair_at(pairs, 3);
  wire [1:0] pair_s5 = pair_at(pairs, 5);
  wire [1:0] pair_s9 = pair_at(pairs, 9);
  wire [1:0] pair_s10 = pair_at(pairs, 10);
  wire [1:0] pair_s13 = pair_at(pairs, 13);

  reg [4*L_W-1:0] row2_l;
  reg [6*L_W-1:0] row3_l;
  reg [PFD_NA*Y_W-1:0] diag_y;
  reg [PFD_NA*EXP_W-1:0] diag_e;
  reg [PFD_NA*SHIFT_W-1:0] gain_shift;
  reg [4*L_W-1:0] back1_l;
  reg [6*L_W-1:0] back0_l;

  always @(posedge clk) begin
    if (pair_s1 == 2'd3) row2_l <= {l_of(l_k1, L21), l_of(l_k1, L20)};
    else row2_l <= {l_of(l_in, L21), l_of(l_in, L20)};

    if (pair_s3 == 2'd0) row3_l <= {l_of(l_in, L32), l_of(l_in, L31), l_of(l_in, L30)};
    else row3_l <= {l_of(l_k1, L32), l_of(l_k1, L31), l_of(l_k1, L30)};

    if (pair_s5 == 2'd3) begin
      diag_y <= y_k2;
      diag_e <= e_k2;
    end else begin
      diag_y <= y_k1;
      diag_e <= e_k1;
    end

    if (pair_s9 == 2'd3) gain_shift <= gain_shift_k3;
    else gain_shift <= gain_shift_k2;

    if (pair_s10 >= 2'd2) back1_l <= l_k3[L21*2*L_W+:4*L_W];
    else back1_l <= {l_of(l_k2, L31), l_of(l_k2, L21)};

    if (pair_s13 == 2'd3) back0_l <= link4;
    else back0_l <= l_k3[0+:6*L_W];
  end

  wire [2*L_W-1:0] back2_l = l_of(l_k2, L32);

  // users of the pair
  wire [LANES*X_USER_W-1:0] x_out;
  wire [LANES*ACC_W-1:0] t_out;
  wire [1:0] pair_in = pair_s0;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_user
      wire [H_USER_W-1:0] h_user = h[H_USER_W*(2*pair_in+lane)+:H_USER_W];
      wire [2*EST_W-1:0] h0 = h_user[0+:2*EST_W];
      wire [2*EST_W-1:0] h1 = h_user[2*EST_W+:2*EST_W];
      wire [2*EST_W-1:0] h2 = h_user[4*EST_W+:2*EST_W];
      wire [2*EST_W-1:0] h3 = h_user[6*EST_W+:2*EST_W];

      // w1[0] = conj(h0) << 8
      wire signed [EST_W-1:0] h0_re = h0[EST_W-1:0];
      wire signed [EST_W-1:0] h0_im = h0[2*EST_W-1:EST_W];
      wire signed [W_W-1:0] w0_re = {
        {(W_W - EST_W - PFD_YS_FRAC) {h0_re[EST_W-1]}}, h0_re, {PFD_YS_FRAC{1'b0}}
      };
      wire signed [W_W-1:0] w0_im = -{
        {(W_W - EST_W - PFD_YS_FRAC) {h0_im[EST_W-1]}}, h0_im, {PFD_YS_FRAC{1'b0}}
      };
      wire [2*W_W-1:0] w1_0 = {w0_im, w0_re};

      // estimates wait for their rows
      wire [2*EST_W-1:0] h1_s1;
      wire [2*EST_W-1:0] h2_s3;
      wire [2*EST_W-1:0] h3_s5;

      pfd_slv_pipe #(
          .WIDTH (2 * EST_W),
          .STAGES(1)
      ) u_h1 (
          .clk (clk),
          .din (h1),
          .dout(h1_s1)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * EST_W),
          .STAGES(3)
      ) u_h2 (
          .clk (clk),
          .din (h2),
          .dout(h2_s3)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * EST_W),
          .STAGES(5)
      ) u_h3 (
          .clk (clk),
          .din (h3),
          .dout(h3_s5)
      );

      // forward substitution
      wire [2*W_W-1:0] w1_0_s2;
      wire [2*W_W-1:0] w1_0_s4;
      wire [2*W_W-1:0] w1_0_s6;
      wire [2*W_W-1:0] w1_1_s2;
      wire [2*W_W-1:0] w1_1_s4;
      wire [2*W_W-1:0] w1_1_s6;
      wire [2*W_W-1:0] w1_2_s4;
      wire [2*W_W-1:0] w1_2_s6;
      wire [2*W_W-1:0] w1_3_s6;

      pfd_slv_pipe #(
          .WIDTH (2 * W_W),
          .STAGES(2)
      ) u_w1_0_s2 (
          .clk (clk),
          .din (w1_0),
          .dout(w1_0_s2)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * W_W),
          .STAGES(2)
      ) u_w1_0_s4 (
          .clk (clk),
          .din (w1_0_s2),
          .dout(w1_0_s4)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * W_W),
          .STAGES(2)
      ) u_w1_0_s6 (
          .clk (clk),
          .din (w1_0_s4),
          .dout(w1_0_s6)
      );

      pfd_slv_fwd_row #(
          .TERMS(1)
      ) u_row1 (
          .clk  (clk),
          .l    (l_of(l_in, L10)),
          .w    (w1_0),
          .h    (h1_s1),
          .w_new(w1_1_s2)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * W_W),
          .STAGES(2)
      ) u_w1_1_s4 (
          .clk (clk),
          .din (w1_1_s2),
          .dout(w1_1_s4)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * W_W),
          .STAGES(2)
      ) u_w1_1_s6 (
          .clk (clk),
          .din (w1_1_s4),
          .dout(w1_1_s6)
      );

      pfd_slv_fwd_row #(
          .TERMS(2)
      ) u_row2 (
          .clk  (clk),
          .l    (row2_l),
          .w    ({w1_1_s2, w1_0_s2}),
          .h    (h2_s3),
          .w_new(w1_2_s4)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * W_W),
          .STAGES(2)
      ) u_w1_2_s6 (
          .clk (clk),
          .din (w1_2_s4),
          .dout(w1_2_s6)
      );

      pfd_slv_fwd_row #(
          .TERMS(3)
      ) u_row3 (
          .clk  (clk),
          .l    (row3_l),
          .w    ({w1_2_s4, w1_1_s4, w1_0_s4}),
          .h    (h3_s5),
          .w_new(w1_3_s6)
      );

      // diagonal
      wire [PFD_NA*2*W_W-1:0] w1_s6 = {w1_3_s6, w1_2_s6, w1_1_s6, w1_0_s6};
      wire [PFD_NA*2*X_W-1:0] w2_s8;

      for (element = 0; element < PFD_NA; element = element + 1) begin : g_diag
        pfd_slv_diag u_diag (
            .clk(clk),
            .w  (w1_s6[2*W_W*element+:2*W_W]),
            .y  (diag_y[Y_W*element+:Y_W]),
            .e  (diag_e[EXP_W*element+:EXP_W]),
            .w2 (w2_s8[2*X_W*element+:2*X_W])
        );
      end

      // gain term
      pfd_slv_gain u_gain (
          .clk  (clk),
          .w    (w1_s6),
          .y    (y_k2),
          .shift(gain_shift),
          .t    (t_out[ACC_W*lane+:ACC_W])
      );

      // back substitution
      wire [2*X_W-1:0] x3_s8 = w2_s8[6*X_W+:2*X_W];
      wire [2*X_W-1:0] w2_2_s10;
      wire [2*X_W-1:0] w2_1_s13;
      wire [2*X_W-1:0] w2_0_s16;
      wire [2*X_W-1:0] x3_s11;
      wire [2*X_W-1:0] x3_s14;
      wire [2*X_W-1:0] x3_s17;
      wire [2*X_W-1:0] x2_s11;
      wire [2*X_W-1:0] x2_s14;
      wire [2*X_W-1:0] x2_s17;
      wire [2*X_W-1:0] x1_s14;
      wire [2*X_W-1:0] x1_s17;
      wire [2*X_W-1:0] x0_s17;

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(2)
      ) u_w2_2 (
          .clk (clk),
          .din (w2_s8[4*X_W+:2*X_W]),
          .dout(w2_2_s10)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(5)
      ) u_w2_1 (
          .clk (clk),
          .din (w2_s8[2*X_W+:2*X_W]),
          .dout(w2_1_s13)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(8)
      ) u_w2_0 (
          .clk (clk),
          .din (w2_s8[0+:2*X_W]),
          .dout(w2_0_s16)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(3)
      ) u_x3_s11 (
          .clk (clk),
          .din (x3_s8),
          .dout(x3_s11)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(3)
      ) u_x3_s14 (
          .clk (clk),
          .din (x3_s11),
          .dout(x3_s14)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(3)
      ) u_x3_s17 (
          .clk (clk),
          .din (x3_s14),
          .dout(x3_s17)
      );

      pfd_slv_back_row #(
          .TERMS(1)
      ) u_back2 (
          .clk  (clk),
          .l    (back2_l),
          .x    (x3_s8),
          .w2   (w2_2_s10),
          .x_new(x2_s11)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(3)
      ) u_x2_s14 (
          .clk (clk),
          .din (x2_s11),
          .dout(x2_s14)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(3)
      ) u_x2_s17 (
          .clk (clk),
          .din (x2_s14),
          .dout(x2_s17)
      );

      pfd_slv_back_row #(
          .TERMS(2)
      ) u_back1 (
          .clk  (clk),
          .l    (back1_l),
          .x    ({x3_s11, x2_s11}),
          .w2   (w2_1_s13),
          .x_new(x1_s14)
      );

      pfd_slv_pipe #(
          .WIDTH (2 * X_W),
          .STAGES(3)
      ) u_x1_s17 (
          .clk (clk),
          .din (x1_s14),
          .dout(x1_s17)
      );

      pfd_slv_back_row #(
          .TERMS(3)
      ) u_back0 (
          .clk  (clk),
          .l    (back0_l),
          .x    ({x3_s14, x2_s14, x1_s14}),
          .w2   (w2_0_s16),
          .x_new(x0_s17)
      );

      assign x_out[X_USER_W*lane+:X_USER_W] = {x3_s17, x2_s17, x1_s17, x0_s17};
    end
  endgenerate

  assign x_valid = valid_q[LAST];
  assign x_pair = pair_at(pairs, LAST);
  assign x_data = x_out;
  assign gain_valid = valid_q[GAIN_STAGE];
  assign gain_pair = pair_at(pairs, GAIN_STAGE);
  assign gain_t = t_out;

endmodule
