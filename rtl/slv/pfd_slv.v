module pfd_slv (
    clk,
    rst_n,
    sch_flush,
    sch_pass_valid,
    sch_pass_pos,
    sch_pass_first,
    sch_pass_last,
    sch_pass_h,
    sch_pass_users,
    sch_pass_ants,
    sch_pass_n0,
    sch_pass_var,
    ctl_pivot_floor,
    slv_out_valid,
    slv_out_pos,
    slv_out_x,
    slv_out_r,
    slv_out_clamps,
    slv_q0_valid,
    slv_q0
);

  `include "pfd_defs.vh"

  localparam integer POS_W = PFD_LOG2N;
  localparam integer EST_W = PFD_EST_W;
  localparam integer VAR_W = PFD_VAR_W;
  localparam integer N0_W = PFD_N0_W;
  localparam integer FLOOR_W = PFD_FLOOR_W;
  localparam integer NORM_W = PFD_NORM_W;
  localparam integer ACC_W = PFD_GAIN_ACC_W;
  localparam integer GAIN_W = PFD_GAIN_W;
  localparam integer LANES = 2;
  localparam integer Q0_SHIFT = PFD_LOG2N;
  localparam integer Q0_SUM_W = ACC_W + 2;
  localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam [Q0_SUM_W-1:0] Q0_ROUND = 1 << (Q0_SHIFT - 1);
  localparam [FLOOR_W-1:0] FLOOR_MIN = PFD_FLOOR_MIN[FLOOR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sch_flush;
  input wire sch_pass_valid;
  input wire [POS_W-1:0] sch_pass_pos;
  input wire sch_pass_first;
  input wire sch_pass_last;
  input wire [PFD_H_BUS_W-1:0] sch_pass_h;
  input wire [PFD_NU-1:0] sch_pass_users;
  input wire [PFD_NA-1:0] sch_pass_ants;
  input wire [N0_W-1:0] sch_pass_n0;
  input wire [PFD_VAR_BUS_W-1:0] sch_pass_var;
  input wire [FLOOR_W-1:0] ctl_pivot_floor;
  output reg slv_out_valid;
  output reg [POS_W-1:0] slv_out_pos;
  output reg [PFD_X_BUS_W-1:0] slv_out_x;
  output reg [NORM_W-1:0] slv_out_r;
  output reg [2:0] slv_out_clamps;
  output reg slv_q0_valid;
  output reg [PFD_Q0_BUS_W-1:0] slv_q0;

  // local reset release, one copy per submodule instance
  localparam integer RST_LANE = 0;
  localparam integer RST_UNIT = RST_LANE + LANES;
  localparam integer RST_FANOUT = RST_UNIT + 1;

  wire [RST_FANOUT-1:0] rst_local_n;
  wire rst_unit_n = rst_local_n[RST_UNIT];

  pfd_rst_local #(
      .FANOUT(RST_FANOUT)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(rst_local_n)
  );

  // inactive users and antennas contribute nothing
  wire [  PFD_H_BUS_W-1:0] h_masked;
  wire [PFD_VAR_BUS_W-1:0] var_masked;

  genvar user;
  genvar ant;
  generate
    for (user = 0; user < PFD_NU; user = user + 1) begin : g_mask
      for (ant = 0; ant < PFD_NA; ant = ant + 1) begin : g_ant
        assign h_masked[2*EST_W*(PFD_NA*user+ant)+:2*EST_W] =
            (sch_pass_users[user] && sch_pass_ants[ant]) ?
            sch_pass_h[2*EST_W*(PFD_NA*user+ant)+:2*EST_W] : {(2 * EST_W) {1'b0}};
      end
      assign var_masked[VAR_W*user+:VAR_W] =
          sch_pass_users[user] ? sch_pass_var[VAR_W*user+:VAR_W] : {VAR_W{1'b0}};
    end
  endgenerate

  // register values below the minimum act as the minimum
  wire [FLOOR_W-1:0] floor = (ctl_pivot_floor < FLOOR_MIN) ? FLOOR_MIN : ctl_pivot_floor;

  // flush copies, one for each lane and one for the gains and outputs
  reg flush_q;
  reg [LANES-1:0] lane_flush_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      flush_q <= 1'b0;
      lane_flush_q <= {LANES{1'b0}};
    end else begin
      flush_q <= sch_flush;
      lane_flush_q <= {LANES{sch_flush}};
    end
  end

  // beats alternate between the lanes across passes
  reg lane_next;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) lane_next <= 1'b0;
    else if (flush_q) lane_next <= 1'b0;
    else if (sch_pass_valid) lane_next <= ~lane_next;
  end

  wire [LANES-1:0] strobe;
  wire [LANES*PFD_X_BUS_W-1:0] lane_x;
  wire [LANES*POS_W-1:0] lane_pos;
  wire [LANES*NORM_W-1:0] lane_r;
  wire [LANES*3-1:0] lane_clamps;
  wire [LANES-1:0] lane_last;
  wire [LANES-1:0] gain_valid;
  wire [LANES*2-1:0] gain_pair;
  wire [LANES-1:0] gain_first;
  wire [LANES-1:0] gain_last;
  wire [LANES*2*ACC_W-1:0] gain_t;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      pfd_slv_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_local_n[RST_LANE+lane]),
          .flush     (lane_flush_q[lane]),
          .in_valid  (sch_pass_valid && (lane_next == lane)),
          .in_pos    (sch_pass_pos),
          .in_first  (sch_pass_first),
          .in_last   (sch_pass_last),
          .in_h      (h_masked),
          .in_var    (var_masked),
          .in_n0     (sch_pass_n0),
          .in_floor  (floor),
          .in_ants   (sch_pass_ants),
          .out_strobe(strobe[lane]),
          .out_x     (lane_x[PFD_X_BUS_W*lane+:PFD_X_BUS_W]),
          .out_pos   (lane_pos[POS_W*lane+:POS_W]),
          .out_r     (lane_r[NORM_W*lane+:NORM_W]),
          .out_clamps(lane_clamps[3*lane+:3]),
          .out_last  (lane_last[lane]),
          .gain_valid(gain_valid[lane]),
          .gain_pair (gain_pair[2*lane+:2]),
          .gain_first(gain_first[lane]),
          .gain_last (gain_last[lane]),
          .gain_t    (gain_t[2*ACC_W*lane+:2*ACC_W])
      );
    end
  endgenerate

  // outputs, from one lane at a time
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      slv_out_valid <= 1'b0;
      slv_q0_valid  <= 1'b0;
    end else if (flush_q) begin
      slv_out_valid <= 1'b0;
      slv_q0_valid  <= 1'b0;
    end else begin
      slv_out_valid <= |strobe;
      slv_q0_valid  <= |(strobe & lane_last);
    end
  end

  always @(posedge clk) begin
    if (strobe[0]) begin
      slv_out_x <= lane_x[0+:PFD_X_BUS_W];
      slv_out_pos <= lane_pos[0+:POS_W];
      slv_out_r <= lane_r[0+:NORM_W];
      slv_out_clamps <= lane_clamps[0+:3];
    end else if (strobe[1]) begin
      slv_out_x <= lane_x[PFD_X_BUS_W+:PFD_X_BUS_W];
      slv_out_pos <= lane_pos[POS_W+:POS_W];
      slv_out_r <= lane_r[NORM_W+:NORM_W];
      slv_out_clamps <= lane_clamps[3+:3];
    end
  end

  // gain accumulation per user pair, which hears from one lane at a time
  genvar pair;
  genvar half;
  generate
    for (pair = 0; pair < PFD_NU / 2; pair = pair + 1) begin : g_pair
      wire from0 = gain_valid[0] && (gain_pair[1:0] == pair);
      wire from1 = gain_valid[1] && (gain_pair[3:2] == pair);
      wire first = from0 ? gain_first[0] : gain_first[1];
      wire last = from0 ? gain_last[0] : gain_last[1];

      for (half = 0; half < 2; half = half + 1) begin : g_user
        wire [ACC_W-1:0] term = from0 ? gain_t[ACC_W*half+:ACC_W] :
            gain_t[2*ACC_W+ACC_W*half+:ACC_W];
        reg [ACC_W-1:0] acc;
        wire [ACC_W-1:0] base = first ? {ACC_W{1'b0}} : acc;
        wire [Q0_SUM_W-1:0] sum = {2'b00, base} + {2'b00, term};
        // the rounding shift drops the low bits
        /* verilator lint_off UNUSEDSIGNAL */
        wire [Q0_SUM_W-1:0] rounded = {2'b00, base} + {2'b00, term} + Q0_ROUND;
        /* verilator lint_on UNUSEDSIGNAL */
        wire q0_high = |rounded[Q0_SUM_W-1:Q0_SHIFT+GAIN_W];

        always @(posedge clk or negedge rst_unit_n) begin
          if (!rst_unit_n) begin
            acc <= {ACC_W{1'b0}};
            slv_q0[GAIN_W*(2*pair+half)+:GAIN_W] <= {GAIN_W{1'b0}};
          end else if (flush_q) begin
            acc <= {ACC_W{1'b0}};
            slv_q0[GAIN_W*(2*pair+half)+:GAIN_W] <= {GAIN_W{1'b0}};
          end else if (from0 || from1) begin
            acc <= (sum[Q0_SUM_W-1:ACC_W] != 2'b00) ? ACC_MAX : sum[ACC_W-1:0];
            if (last) begin
              slv_q0[GAIN_W*(2*pair+half)+:GAIN_W] <=
                  q0_high ? GAIN_MAX : rounded[Q0_SHIFT+:GAIN_W];
            end
          end
        end
      end
    end
  endgenerate

endmodule
