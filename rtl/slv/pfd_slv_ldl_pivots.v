module pfd_slv_ldl_pivots (
    clk,
    rst_n,
    flush,
    at,
    a00,
    floor_k1,
    ants_k8,
    pivot_valid,
    pivots,
    pivot_clamped,
    recip_y,
    recip_e,
    y_out,
    e_out,
    clamps
);

  `include "pfd_defs.vh"

  localparam integer A_W = PFD_GAM_W;
  localparam integer D_W = PFD_GAM_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer RECIP_OUT_W = Y_W + EXP_W;
  localparam integer FLOOR_W = PFD_FLOOR_W;
  localparam integer LAST = 35;

  input wire clk;
  input wire rst_n;
  input wire flush;
  // this part of the schedule reads only some of the offsets
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LAST:0] at;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [A_W-1:0] a00;
  input wire [FLOOR_W-1:0] floor_k1;
  input wire [PFD_NA-1:0] ants_k8;
  input wire [3:1] pivot_valid;
  input wire [3*D_W-1:0] pivots;
  input wire [3:1] pivot_clamped;
  output wire [3*Y_W-1:0] recip_y;
  output wire [3*EXP_W-1:0] recip_e;
  output wire [4*Y_W-1:0] y_out;
  output wire [4*EXP_W-1:0] e_out;
  output wire [2:0] clamps;

  wire [D_W-1:0] d1 = pivots[0+:D_W];
  wire [D_W-1:0] d2 = pivots[D_W+:D_W];
  wire [D_W-1:0] d3 = pivots[2*D_W+:D_W];
  wire clamp1 = pivot_clamped[1];
  wire clamp2 = pivot_clamped[2];
  wire clamp3 = pivot_clamped[3];

  // column 0 pivot
  reg [D_W-1:0] d0;
  reg clamp0;
  wire low0 = $signed(a00) < $signed({1'b0, floor_k1});

  always @(posedge clk) begin
    if (at[6]) begin
      d0 <= low0 ? {{(D_W - FLOOR_W) {1'b0}}, floor_k1} : a00[D_W-1:0];
      clamp0 <= low0;
    end
  end

  // reciprocals of the four pivots
  wire [  Y_W-1:0] y0;
  wire [  Y_W-1:0] y1;
  wire [  Y_W-1:0] y2;
  wire [  Y_W-1:0] y3;
  wire [EXP_W-1:0] e0;
  wire [EXP_W-1:0] e1;
  wire [EXP_W-1:0] e2;
  wire [EXP_W-1:0] e3;

  // the pivots run on a fixed schedule, so the reciprocal valid flags are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  pfd_slv_recip u_recip0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (at[7]),
      .in_d     (d0),
      .out_valid(),
      .out_y    (y0),
      .out_e    (e0)
  );

  pfd_slv_recip u_recip1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (pivot_valid[1]),
      .in_d     (d1),
      .out_valid(),
      .out_y    (y1),
      .out_e    (e1)
  );

  pfd_slv_recip u_recip2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (pivot_valid[2]),
      .in_d     (d2),
      .out_valid(),
      .out_y    (y2),
      .out_e    (e2)
  );

  pfd_slv_recip u_recip3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (pivot_valid[3]),
      .in_d     (d3),
      .out_valid(),
      .out_y    (y3),
      .out_e    (e3)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign recip_y = {y2, y1, y0};
  assign recip_e = {e2, e1, e0};

  // reciprocals aligned at offset 35
  wire [RECIP_OUT_W-1:0] recip0_k9;
  wire [RECIP_OUT_W-1:0] recip1_k9;
  wire [RECIP_OUT_W-1:0] recip2_k9;
  wire [RECIP_OUT_W-1:0] recip3_k9;

  pfd_slv_chain #(
      .WIDTH(RECIP_OUT_W),
      .LINKS(7)
  ) u_recip0_k9 (
      .clk (clk),
      .load({at[35], at[31], at[27], at[23], at[19], at[15], at[11]}),
      .din ({e0, y0}),
      .dout(recip0_k9)
  );

  pfd_slv_chain #(
      .WIDTH(RECIP_OUT_W),
      .LINKS(5)
  ) u_recip1_k9 (
      .clk (clk),
      .load({at[35], at[31], at[27], at[23], at[19]}),
      .din ({e1, y1}),
      .dout(recip1_k9)
  );

  pfd_slv_chain #(
      .WIDTH(RECIP_OUT_W),
      .LINKS(3)
  ) u_recip2_k9 (
      .clk (clk),
      .load({at[35], at[31], at[27]}),
      .din ({e2, y2}),
      .dout(recip2_k9)
  );

  pfd_slv_chain #(
      .WIDTH(RECIP_OUT_W),
      .LINKS(1)
  ) u_recip3_k9 (
      .clk (clk),
      .load(at[35]),
      .din ({e3, y3}),
      .dout(recip3_k9)
  );

  assign y_out = {recip3_k9[0+:Y_W], recip2_k9[0+:Y_W], recip1_k9[0+:Y_W], recip0_k9[0+:Y_W]};
  assign e_out = {
    recip3_k9[Y_W+:EXP_W], recip2_k9[Y_W+:EXP_W], recip1_k9[Y_W+:EXP_W], recip0_k9[Y_W+:EXP_W]
  };

  // clamp flags of the active antennas
  wire clamp0_k3;
  wire [1:0] clamps01_k5;
  wire [2:0] clamps012_k7;
  wire [3:0] clamps_k8;

  pfd_slv_chain #(
      .WIDTH(1),
      .LINKS(2)
  ) u_clamp0_k3 (
      .clk (clk),
      .load({at[11], at[7]}),
      .din (clamp0),
      .dout(clamp0_k3)
  );

  pfd_slv_chain #(
      .WIDTH(2),
      .LINKS(2)
  ) u_clamps01_k5 (
      .clk (clk),
      .load({at[19], at[15]}),
      .din ({clamp1, clamp0_k3}),
      .dout(clamps01_k5)
  );

  pfd_slv_chain #(
      .WIDTH(3),
      .LINKS(2)
  ) u_clamps012_k7 (
      .clk (clk),
      .load({at[27], at[23]}),
      .din ({clamp2, clamps01_k5}),
      .dout(clamps012_k7)
  );

  pfd_slv_chain #(
      .WIDTH(4),
      .LINKS(1)
  ) u_clamps_k8 (
      .clk (clk),
      .load(at[31]),
      .din ({clamp3, clamps012_k7}),
      .dout(clamps_k8)
  );

  wire [3:0] counted = clamps_k8 & ants_k8;
  wire [2:0] count = {2'b0, counted[0]} + {2'b0, counted[1]} + {2'b0, counted[2]} + {2'b0, counted[3]};

  pfd_slv_chain #(
      .WIDTH(3),
      .LINKS(1)
  ) u_clamps_k9 (
      .clk (clk),
      .load(at[35]),
      .din (count),
      .dout(clamps)
  );

endmodule
