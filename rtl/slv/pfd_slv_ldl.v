module pfd_slv_ldl (
    clk,
    rst_n,
    flush,
    start,
    floor,
    ants,
    a_diag,
    a_phase1,
    a_phase2,
    a_phase3,
    l_out,
    y_out,
    e_out,
    clamps
);

  `include "pfd_defs.vh"

  localparam integer A_W = PFD_GAM_W;
  localparam integer A_BUS_W = 4 * A_W;
  localparam integer L_W = PFD_L_W;
  localparam integer D_W = PFD_GAM_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer FLOOR_W = PFD_FLOOR_W;
  localparam integer LAST = 35;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [FLOOR_W-1:0] floor;
  input wire [PFD_NA-1:0] ants;
  input wire [A_BUS_W-1:0] a_diag;
  input wire [A_BUS_W-1:0] a_phase1;
  input wire [A_BUS_W-1:0] a_phase2;
  input wire [A_BUS_W-1:0] a_phase3;
  output wire [6*2*L_W-1:0] l_out;
  output wire [4*Y_W-1:0] y_out;
  output wire [4*EXP_W-1:0] e_out;
  output wire [2:0] clamps;

  // offset strobes, with link m of every chain loading at offset 4m - 1
  reg  [LAST:1] st;
  wire [LAST:0] at = {st, start};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st <= {LAST{1'b0}};
    else if (flush) st <= {LAST{1'b0}};
    else st <= at[LAST-1:0];
  end

  // entries of A as the normalizer delivers them
  wire [A_W-1:0] a00 = a_diag[0+:A_W];
  wire [3*A_W-1:0] diag_rest = a_diag[A_W+:3*A_W];
  wire [2*A_W-1:0] a10_in = a_phase1[0+:2*A_W];
  wire [2*A_W-1:0] a20_in = a_phase1[2*A_W+:2*A_W];
  wire [2*A_W-1:0] a30_in = a_phase2[0+:2*A_W];
  wire [2*A_W-1:0] a21_in = a_phase2[2*A_W+:2*A_W];
  wire [2*A_W-1:0] a31_in = a_phase3[0+:2*A_W];
  wire [2*A_W-1:0] a32_in = a_phase3[2*A_W+:2*A_W];

  // floor and antennas
  wire [FLOOR_W-1:0] floor_k1;
  wire [FLOOR_W-1:0] floor_k3;
  wire [FLOOR_W-1:0] floor_k5;
  wire [FLOOR_W-1:0] floor_k7;
  wire [PFD_NA-1:0] ants_k8;

  pfd_slv_chain #(
      .WIDTH(FLOOR_W),
      .LINKS(1)
  ) u_floor_k1 (
      .clk (clk),
      .load(at[3]),
      .din (floor),
      .dout(floor_k1)
  );

  pfd_slv_chain #(
      .WIDTH(FLOOR_W),
      .LINKS(2)
  ) u_floor_k3 (
      .clk (clk),
      .load({at[11], at[7]}),
      .din (floor_k1),
      .dout(floor_k3)
  );

  pfd_slv_chain #(
      .WIDTH(FLOOR_W),
      .LINKS(2)
  ) u_floor_k5 (
      .clk (clk),
      .load({at[19], at[15]}),
      .din (floor_k3),
      .dout(floor_k5)
  );

  pfd_slv_chain #(
      .WIDTH(FLOOR_W),
      .LINKS(2)
  ) u_floor_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din (floor_k5),
      .dout(floor_k7)
  );

  pfd_slv_chain #(
      .WIDTH(PFD_NA),
      .LINKS(8)
  ) u_ants_k8 (
      .clk (clk),
      .load({at[31], at[27], at[23], at[19], at[15], at[11], at[7], at[3]}),
      .din (ants),
      .dout(ants_k8)
  );

  // matrix entries
  wire [3*A_W-1:0] diag_k3;
  wire [2*A_W-1:0] diag_k5;
  wire [  A_W-1:0] a33_k7;
  wire [4*A_W-1:0] left_k2;
  wire [4*A_W-1:0] left_k3;
  wire [2*A_W-1:0] a20_k5;
  wire [8*A_W-1:0] lower_k3;
  wire [4*A_W-1:0] lower_k5;
  wire [2*A_W-1:0] a30_k7;

  pfd_slv_chain #(
      .WIDTH(3 * A_W),
      .LINKS(2)
  ) u_diag_k3 (
      .clk (clk),
      .load({at[11], at[7]}),
      .din (diag_rest),
      .dout(diag_k3)
  );

  pfd_slv_chain #(
      .WIDTH(2 * A_W),
      .LINKS(2)
  ) u_diag_k5 (
      .clk (clk),
      .load({at[19], at[15]}),
      .din (diag_k3[A_W+:2*A_W]),
      .dout(diag_k5)
  );

  pfd_slv_chain #(
      .WIDTH(A_W),
      .LINKS(2)
  ) u_a33_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din (diag_k5[A_W+:A_W]),
      .dout(a33_k7)
  );

  pfd_slv_chain #(
      .WIDTH(4 * A_W),
      .LINKS(1)
  ) u_left_k2 (
      .clk (clk),
      .load(at[7]),
      .din ({a20_in, a10_in}),
      .dout(left_k2)
  );

  pfd_slv_chain #(
      .WIDTH(4 * A_W),
      .LINKS(1)
  ) u_left_k3 (
      .clk (clk),
      .load(at[11]),
      .din (left_k2),
      .dout(left_k3)
  );

  pfd_slv_chain #(
      .WIDTH(2 * A_W),
      .LINKS(2)
  ) u_a20_k5 (
      .clk (clk),
      .load({at[19], at[15]}),
      .din (left_k3[2*A_W+:2*A_W]),
      .dout(a20_k5)
  );

  pfd_slv_chain #(
      .WIDTH(8 * A_W),
      .LINKS(1)
  ) u_lower_k3 (
      .clk (clk),
      .load(at[11]),
      .din ({a32_in, a31_in, a21_in, a30_in}),
      .dout(lower_k3)
  );

  pfd_slv_chain #(
      .WIDTH(4 * A_W),
      .LINKS(2)
  ) u_lower_k5 (
      .clk (clk),
      .load({at[19], at[15]}),
      .din ({lower_k3[6*A_W+:2*A_W], lower_k3[0+:2*A_W]}),
      .dout(lower_k5)
  );

  pfd_slv_chain #(
      .WIDTH(2 * A_W),
      .LINKS(2)
  ) u_a30_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din (lower_k5[0+:2*A_W]),
      .dout(a30_k7)
  );

  wire [A_W-1:0] a11_k3 = diag_k3[0+:A_W];
  wire [A_W-1:0] a22_k5 = diag_k5[0+:A_W];
  wire [2*A_W-1:0] a10_k2 = left_k2[0+:2*A_W];
  wire [2*A_W-1:0] a20_k2 = left_k2[2*A_W+:2*A_W];
  wire [2*A_W-1:0] a10_k3 = left_k3[0+:2*A_W];
  wire [2*A_W-1:0] a20_k3 = left_k3[2*A_W+:2*A_W];
  wire [2*A_W-1:0] a30_k3 = lower_k3[0+:2*A_W];
  wire [2*A_W-1:0] a21_k3 = lower_k3[2*A_W+:2*A_W];
  wire [2*A_W-1:0] a31_k3 = lower_k3[4*A_W+:2*A_W];
  wire [2*A_W-1:0] a30_k5 = lower_k5[0+:2*A_W];
  wire [2*A_W-1:0] a32_k5 = lower_k5[2*A_W+:2*A_W];

  // pivots, reciprocals and clamp count
  wire [3:1] pivot_valid;
  wire [3*D_W-1:0] pivots;
  wire [3:1] pivot_clamped;
  wire [3*Y_W-1:0] recip_y;
  wire [3*EXP_W-1:0] recip_e;

  pfd_slv_ldl_pivots u_pivots (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .at           (at),
      .a00          (a00),
      .floor_k1     (floor_k1),
      .ants_k8      (ants_k8),
      .pivot_valid  (pivot_valid),
      .pivots       (pivots),
      .pivot_clamped(pivot_clamped),
      .recip_y      (recip_y),
      .recip_e      (recip_e),
      .y_out        (y_out),
      .e_out        (e_out),
      .clamps       (clamps)
  );

  // columns of L
  pfd_slv_ldl_columns u_columns (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .at           (at),
      .a11_k3       (a11_k3),
      .a22_k5       (a22_k5),
      .a33_k7       (a33_k7),
      .a10_k2       (a10_k2),
      .a20_k2       (a20_k2),
      .a10_k3       (a10_k3),
      .a20_k3       (a20_k3),
      .a30_k3       (a30_k3),
      .a21_k3       (a21_k3),
      .a31_k3       (a31_k3),
      .a20_k5       (a20_k5),
      .a30_k5       (a30_k5),
      .a32_k5       (a32_k5),
      .a30_k7       (a30_k7),
      .floor_k3     (floor_k3),
      .floor_k5     (floor_k5),
      .floor_k7     (floor_k7),
      .recip_y      (recip_y),
      .recip_e      (recip_e),
      .pivot_valid  (pivot_valid),
      .pivots       (pivots),
      .pivot_clamped(pivot_clamped),
      .l_out        (l_out)
  );

endmodule
