module pfd_slv_lane (
    clk,
    rst_n,
    flush,
    in_valid,
    in_pos,
    in_first,
    in_last,
    in_h,
    in_var,
    in_n0,
    in_floor,
    in_ants,
    out_strobe,
    out_x,
    out_pos,
    out_r,
    out_clamps,
    out_last,
    gain_valid,
    gain_pair,
    gain_first,
    gain_last,
    gain_t
);

  `include "pfd_defs.vh"

  localparam integer POS_W = PFD_LOG2N;
  localparam integer N0_W = PFD_N0_W;
  localparam integer FLOOR_W = PFD_FLOOR_W;
  localparam integer NORM_W = PFD_NORM_W;
  localparam integer ACC_W = PFD_GAIN_ACC_W;
  localparam integer L_W = PFD_L_W;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer A_W = PFD_GAM_W;
  localparam integer PAIR_X_W = 2 * PFD_NA * 2 * PFD_X_W;
  localparam integer META_W = POS_W + 2;
  localparam integer BEAT_W = META_W + PFD_H_BUS_W + PFD_VAR_BUS_W + N0_W + FLOOR_W + PFD_NA;

  // processing offsets of the solve start and the output register load
  localparam integer SOLVE_START = 36;
  localparam integer OUT_LOAD = 56;
  // input to output with no padding, then the padding that meets PFD_SLV_LATENCY
  localparam integer NATURAL = OUT_LOAD + 2;
  localparam integer PAD = PFD_SLV_LATENCY - NATURAL;
  localparam integer PAD_LINKS = (PAD > 0) ? (PAD - 1) / 4 + 1 : 1;
  localparam integer LAST = PAD + OUT_LOAD;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [POS_W-1:0] in_pos;
  input wire in_first;
  input wire in_last;
  input wire [PFD_H_BUS_W-1:0] in_h;
  input wire [PFD_VAR_BUS_W-1:0] in_var;
  input wire [N0_W-1:0] in_n0;
  input wire [FLOOR_W-1:0] in_floor;
  input wire [PFD_NA-1:0] in_ants;
  output wire out_strobe;
  output wire [PFD_X_BUS_W-1:0] out_x;
  output wire [POS_W-1:0] out_pos;
  output wire [NORM_W-1:0] out_r;
  output wire [2:0] out_clamps;
  output wire out_last;
  output wire gain_valid;
  output wire [1:0] gain_pair;
  output wire gain_first;
  output wire gain_last;
  output wire [2*ACC_W-1:0] gain_t;

  // the beat waits in the input register for at least four cycles
  reg arrived;
  reg [BEAT_W-1:0] beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arrived <= 1'b0;
    else if (flush) arrived <= 1'b0;
    else arrived <= in_valid;
  end

  always @(posedge clk) begin
    if (in_valid) beat <= {in_ants, in_floor, in_n0, in_var, in_h, in_last, in_first, in_pos};
  end

  // offset strobes from the input register
  reg  [LAST:1] st;
  wire [LAST:0] at = {st, arrived};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st <= {LAST{1'b0}};
    else if (flush) st <= {LAST{1'b0}};
    else st <= at[LAST-1:0];
  end

  wire [OUT_LOAD:0] pt = at[PAD+:OUT_LOAD+1];

  // padding to the stated latency, where the subcarrier is narrowest
  wire [BEAT_W-1:0] k0;

  generate
    if (PAD > 0) begin : g_pad
      wire [PAD_LINKS-1:0] pad_load;
      genvar link;
      for (link = 0; link < PAD_LINKS; link = link + 1) begin : g_load
        assign pad_load[link] = at[PAD-1-4*(PAD_LINKS-1-link)];
      end

      pfd_slv_chain #(
          .WIDTH(BEAT_W),
          .LINKS(PAD_LINKS)
      ) u_pad (
          .clk (clk),
          .load(pad_load),
          .din (beat),
          .dout(k0)
      );
    end else begin : g_no_pad
      assign k0 = beat;
    end
  endgenerate

  wire [META_W-1:0] meta_k0 = k0[0+:META_W];
  wire [PFD_H_BUS_W-1:0] h_k0 = k0[META_W+:PFD_H_BUS_W];
  wire [PFD_VAR_BUS_W-1:0] var_k0 = k0[META_W+PFD_H_BUS_W+:PFD_VAR_BUS_W];
  wire [N0_W-1:0] n0_k0 = k0[META_W+PFD_H_BUS_W+PFD_VAR_BUS_W+:N0_W];
  wire [FLOOR_W-1:0] floor_k0 = k0[BEAT_W-PFD_NA-1-:FLOOR_W];
  wire [PFD_NA-1:0] ants_k0 = k0[BEAT_W-1-:PFD_NA];

  // hermitian matrix and normalization
  wire [4*A_W-1:0] a_diag;
  wire [4*A_W-1:0] a_phase1;
  wire [4*A_W-1:0] a_phase2;
  wire [4*A_W-1:0] a_phase3;
  wire [NORM_W-1:0] r_hold;

  pfd_slv_gram u_gram (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (pt[0]),
      .h       (h_k0),
      .variance(var_k0),
      .n0      (n0_k0),
      .a_diag  (a_diag),
      .a_phase1(a_phase1),
      .a_phase2(a_phase2),
      .a_phase3(a_phase3),
      .r       (r_hold)
  );

  // factorization
  wire [6*2*L_W-1:0] l_k9;
  wire [PFD_NA*Y_W-1:0] y_k9;
  wire [PFD_NA*EXP_W-1:0] e_k9;
  wire [2:0] clamps_k9;

  pfd_slv_ldl u_ldl (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .start   (pt[0]),
      .floor   (floor_k0),
      .ants    (ants_k0),
      .a_diag  (a_diag),
      .a_phase1(a_phase1),
      .a_phase2(a_phase2),
      .a_phase3(a_phase3),
      .l_out   (l_k9),
      .y_out   (y_k9),
      .e_out   (e_k9),
      .clamps  (clamps_k9)
  );

  // estimates, position and normalization until the solve
  wire [PFD_H_BUS_W-1:0] h_k9;
  wire [NORM_W-1:0] r_k9;
  wire [META_W-1:0] meta_k12;
  wire [POS_W:0] meta_k14;
  wire [NORM_W+3-1:0] result_k14;

  pfd_slv_chain #(
      .WIDTH(PFD_H_BUS_W),
      .LINKS(9)
  ) u_h_k9 (
      .clk (clk),
      .load({pt[35], pt[31], pt[27], pt[23], pt[19], pt[15], pt[11], pt[7], pt[3]}),
      .din (h_k0),
      .dout(h_k9)
  );

  pfd_slv_chain #(
      .WIDTH(NORM_W),
      .LINKS(8)
  ) u_r_k9 (
      .clk (clk),
      .load({pt[35], pt[31], pt[27], pt[23], pt[19], pt[15], pt[11], pt[7]}),
      .din (r_hold),
      .dout(r_k9)
  );

  pfd_slv_chain #(
      .WIDTH(META_W),
      .LINKS(12)
  ) u_meta_k12 (
      .clk(clk),
      .load({
        pt[47], pt[43], pt[39], pt[35], pt[31], pt[27], pt[23], pt[19], pt[15], pt[11], pt[7], pt[3]
      }),
      .din(meta_k0),
      .dout(meta_k12)
  );

  pfd_slv_chain #(
      .WIDTH(POS_W + 1),
      .LINKS(2)
  ) u_meta_k14 (
      .clk (clk),
      .load({pt[55], pt[51]}),
      .din ({meta_k12[POS_W+1], meta_k12[POS_W-1:0]}),
      .dout(meta_k14)
  );

  pfd_slv_chain #(
      .WIDTH(NORM_W + 3),
      .LINKS(5)
  ) u_result_k14 (
      .clk (clk),
      .load({pt[55], pt[51], pt[47], pt[43], pt[39]}),
      .din ({clamps_k9, r_k9}),
      .dout(result_k14)
  );

  // solve for the users, two per cycle
  wire x_valid;
  wire [1:0] x_pair;
  wire [PAIR_X_W-1:0] x_data;

  pfd_slv_solve u_solve (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (pt[SOLVE_START]),
      .h         (h_k9),
      .l_in      (l_k9),
      .y_in      (y_k9),
      .e_in      (e_k9),
      .r_in      (r_k9),
      .x_valid   (x_valid),
      .x_pair    (x_pair),
      .x_data    (x_data),
      .gain_valid(gain_valid),
      .gain_pair (gain_pair),
      .gain_t    (gain_t)
  );

  // the first three pairs wait for the last
  reg [PAIR_X_W-1:0] pair0_hold;
  reg [PAIR_X_W-1:0] pair1_hold;
  reg [PAIR_X_W-1:0] pair2_hold;

  always @(posedge clk) begin
    if (x_valid && x_pair == 2'd0) pair0_hold <= x_data;
    if (x_valid && x_pair == 2'd1) pair1_hold <= x_data;
    if (x_valid && x_pair == 2'd2) pair2_hold <= x_data;
  end

  assign out_strobe = pt[OUT_LOAD];
  assign out_x = {x_data, pair2_hold, pair1_hold, pair0_hold};
  assign out_pos = meta_k14[POS_W-1:0];
  assign out_last = meta_k14[POS_W];
  assign out_r = result_k14[NORM_W-1:0];
  assign out_clamps = result_k14[NORM_W+:3];
  assign gain_first = meta_k12[POS_W];
  assign gain_last = meta_k12[POS_W+1];

endmodule
