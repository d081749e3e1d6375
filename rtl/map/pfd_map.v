module pfd_map (
    clk,
    rst_n,
    sch_flush,
    sch_ctx_valid,
    sch_ctx_user,
    sch_ctx_mode,
    sch_ctx_q0,
    sch_ctx_var,
    sch_ctx_sh,
    ic_tz_valid,
    ic_tz_addr,
    ic_tz_user,
    ic_tz_data,
    ic_tz_last,
    map_llr_valid,
    map_llr_addr,
    map_llr_user,
    map_llr_data,
    map_llr_last,
    dec_ext_valid,
    dec_ext_step,
    dec_ext_data,
    dec_ext_user,
    dec_ext_last,
    dec_app_data,
    map_sv_valid,
    map_sv_step,
    map_sv_data,
    map_var_valid,
    map_var_user,
    map_var,
    map_sv_peak
);

  `include "pfd_defs.vh"

  localparam integer ADDR_W = PFD_LOG2N - 1;
  localparam integer STEP_W = PFD_LOG2N;
  localparam integer USER_W = 3;
  localparam integer LANES = 2;
  localparam integer LLR_BUS_W = 4 * PFD_LLR_W;
  localparam integer EXT_W = 2 * PFD_LLR_W;
  localparam integer SV_LANE_W = 2 * PFD_SV_W;
  localparam integer SCALE_W = PFD_RECIP_W - 1;
  localparam integer CODE_W = 6;
  localparam integer APP_LANE_W = 16 * 10;

  input wire clk;
  input wire rst_n;
  input wire sch_flush;
  input wire sch_ctx_valid;
  input wire [USER_W-1:0] sch_ctx_user;
  input wire sch_ctx_mode;
  input wire [PFD_GAIN_W-1:0] sch_ctx_q0;
  input wire [PFD_VAR_W-1:0] sch_ctx_var;
  input wire [PFD_SHIFT_W-1:0] sch_ctx_sh;
  input wire ic_tz_valid;
  input wire [ADDR_W-1:0] ic_tz_addr;
  input wire [USER_W-1:0] ic_tz_user;
  input wire [PFD_PAIR_W-1:0] ic_tz_data;
  input wire ic_tz_last;
  output wire map_llr_valid;
  output wire [ADDR_W-1:0] map_llr_addr;
  output wire [USER_W-1:0] map_llr_user;
  output wire [LLR_BUS_W-1:0] map_llr_data;
  output wire map_llr_last;
  input wire [LANES-1:0] dec_ext_valid;
  input wire [LANES*STEP_W-1:0] dec_ext_step;
  input wire [LANES*EXT_W-1:0] dec_ext_data;
  input wire [LANES*USER_W-1:0] dec_ext_user;
  input wire [LANES-1:0] dec_ext_last;
  input wire [LANES*APP_LANE_W-1:0] dec_app_data;
  output wire [LANES-1:0] map_sv_valid;
  output wire [LANES*STEP_W-1:0] map_sv_step;
  output wire [LANES*SV_LANE_W-1:0] map_sv_data;
  output wire [LANES-1:0] map_var_valid;
  output wire [LANES*USER_W-1:0] map_var_user;
  output wire [LANES*PFD_VAR_W-1:0] map_var;
  output wire [LANES*PFD_SV_W-1:0] map_sv_peak;

  // local reset release, one copy per submodule instance
  localparam integer RST_CTX = 0;
  localparam integer RST_LLR = 1;
  localparam integer RST_SOFT = 2;
  localparam integer RST_UNIT = RST_SOFT + LANES;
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

  // flush copy
  reg flush_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sch_flush;
    end
  end

  // per-user context
  wire [PFD_NU*SCALE_W-1:0] ctx_scale;
  wire [PFD_NU*CODE_W-1:0] ctx_code;
  wire [PFD_NU-1:0] ctx_zero;
  wire [PFD_NU-1:0] ctx_mode;
  wire [PFD_NU*PFD_BS_W-1:0] ctx_soft_scale;

  pfd_map_ctx u_ctx (
      .clk           (clk),
      .rst_n         (rst_local_n[RST_CTX]),
      .flush         (flush_q),
      .sch_ctx_valid (sch_ctx_valid),
      .sch_ctx_user  (sch_ctx_user),
      .sch_ctx_mode  (sch_ctx_mode),
      .sch_ctx_q0    (sch_ctx_q0),
      .sch_ctx_var   (sch_ctx_var),
      .sch_ctx_sh    (sch_ctx_sh),
      .ctx_scale     (ctx_scale),
      .ctx_code      (ctx_code),
      .ctx_zero      (ctx_zero),
      .ctx_mode      (ctx_mode),
      .ctx_soft_scale(ctx_soft_scale)
  );

  // LLRs or metric values, two symbols per beat
  pfd_map_llr u_llr (
      .clk          (clk),
      .rst_n        (rst_local_n[RST_LLR]),
      .flush        (flush_q),
      .ctx_scale    (ctx_scale),
      .ctx_code     (ctx_code),
      .ctx_zero     (ctx_zero),
      .ic_tz_valid  (ic_tz_valid),
      .ic_tz_addr   (ic_tz_addr),
      .ic_tz_user   (ic_tz_user),
      .ic_tz_data   (ic_tz_data),
      .ic_tz_last   (ic_tz_last),
      .map_llr_valid(map_llr_valid),
      .map_llr_addr (map_llr_addr),
      .map_llr_user (map_llr_user),
      .map_llr_data (map_llr_data),
      .map_llr_last (map_llr_last)
  );

  // soft values per decoder lane
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      pfd_map_soft u_soft (
          .clk           (clk),
          .rst_n         (rst_local_n[RST_SOFT+lane]),
          .flush         (flush_q),
          .ctx_mode      (ctx_mode),
          .ctx_soft_scale(ctx_soft_scale),
          .ext_valid     (dec_ext_valid[lane]),
          .ext_step      (dec_ext_step[lane*STEP_W+:STEP_W]),
          .ext_data      (dec_ext_data[lane*EXT_W+:EXT_W]),
          .ext_app       (dec_app_data[lane*APP_LANE_W+:APP_LANE_W]),
          .ext_user      (dec_ext_user[lane*USER_W+:USER_W]),
          .ext_last      (dec_ext_last[lane]),
          .sv_valid      (map_sv_valid[lane]),
          .sv_step       (map_sv_step[lane*STEP_W+:STEP_W]),
          .sv_data       (map_sv_data[lane*SV_LANE_W+:SV_LANE_W]),
          .var_valid     (map_var_valid[lane]),
          .var_user      (map_var_user[lane*USER_W+:USER_W]),
          .var_value     (map_var[lane*PFD_VAR_W+:PFD_VAR_W]),
          .sv_peak       (map_sv_peak[lane*PFD_SV_W+:PFD_SV_W])
      );
    end
  endgenerate

endmodule
