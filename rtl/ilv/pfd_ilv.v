module pfd_ilv (
    clk,
    rst_n,
    sch_flush,
    ctl_perm_cfg_valid,
    ctl_perm_bank,
    ctl_perm_kind,
    ctl_perm_wr_valid,
    ctl_perm_waddr,
    ctl_perm_wdata,
    ctl_perm_commit,
    ilv_perm_busy,
    ilv_perm_valid,
    ilv_perm_kind,
    ilv_perm_fail,
    ilv_perm_rebuild,
    ilv_build_bank,
    sch_assign_valid,
    sch_assign_user,
    sch_assign_lane,
    sch_assign_bank,
    sch_assign_mode,
    ilv_assign_ready,
    map_llr_valid,
    map_llr_addr,
    map_llr_user,
    map_llr_data,
    map_llr_last,
    ilv_dec_valid,
    ilv_dec_ready,
    ilv_dec_data,
    ilv_dec_first,
    ilv_dec_last,
    ilv_dec_user,
    ilv_dec_mode,
    map_sv_valid,
    map_sv_step,
    map_sv_data,
    sch_gather_start,
    sch_gather_user,
    ilv_gather_valid,
    ilv_gather_addr,
    ilv_gather_data,
    ilv_gather_last,
    ilv_perr
);

  `include "pfd_defs.vh"

  localparam integer LANES = 2;
  localparam integer USER_W = 3;
  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer BEAT_W = 9;
  localparam integer STEP_W = 10;
  localparam integer METRIC_W = 16;
  localparam integer SOFT_W = 2 * PFD_SV_W;
  localparam integer PARTS = 4;
  localparam integer INV_W = 2 * POS_W;

  input wire clk;
  input wire rst_n;
  input wire sch_flush;
  input wire ctl_perm_cfg_valid;
  input wire [BANK_W-1:0] ctl_perm_bank;
  input wire ctl_perm_kind;
  input wire ctl_perm_wr_valid;
  input wire [POS_W-1:0] ctl_perm_waddr;
  input wire [POS_W-1:0] ctl_perm_wdata;
  input wire ctl_perm_commit;
  output wire ilv_perm_busy;
  output wire [PFD_BANKS-1:0] ilv_perm_valid;
  output wire [PFD_BANKS-1:0] ilv_perm_kind;
  output wire ilv_perm_fail;
  output wire ilv_perm_rebuild;
  output wire [BANK_W-1:0] ilv_build_bank;
  input wire sch_assign_valid;
  input wire [USER_W-1:0] sch_assign_user;
  input wire sch_assign_lane;
  input wire [BANK_W-1:0] sch_assign_bank;
  input wire sch_assign_mode;
  output wire ilv_assign_ready;
  input wire map_llr_valid;
  input wire [BEAT_W-1:0] map_llr_addr;
  input wire [USER_W-1:0] map_llr_user;
  input wire [2*METRIC_W-1:0] map_llr_data;
  input wire map_llr_last;
  output wire [LANES-1:0] ilv_dec_valid;
  input wire [LANES-1:0] ilv_dec_ready;
  output wire [LANES*METRIC_W-1:0] ilv_dec_data;
  output wire [LANES-1:0] ilv_dec_first;
  output wire [LANES-1:0] ilv_dec_last;
  output wire [LANES*USER_W-1:0] ilv_dec_user;
  output wire [LANES-1:0] ilv_dec_mode;
  input wire [LANES-1:0] map_sv_valid;
  input wire [LANES*STEP_W-1:0] map_sv_step;
  input wire [LANES*SOFT_W-1:0] map_sv_data;
  input wire sch_gather_start;
  input wire [USER_W-1:0] sch_gather_user;
  output wire ilv_gather_valid;
  output wire [BEAT_W-1:0] ilv_gather_addr;
  output wire [PFD_PAIR_W-1:0] ilv_gather_data;
  output wire ilv_gather_last;
  output wire ilv_perr;

  // local reset release, one copy per submodule instance
  localparam integer RST_PERM = 0;
  localparam integer RST_LANE = 1;
  localparam integer RST_SOFT = RST_LANE + LANES;
  localparam integer RST_GATHER = RST_SOFT + LANES;
  localparam integer RST_UNIT = RST_GATHER + 1;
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

  // flush at the boundary; the lanes, the gather and the table streams keep copies of their own
  reg flush_q;
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sch_flush;
    end
  end

  // users: lane, bank and mode from the assignment, soft-value buffer from the lane start
  reg     [       PFD_NU-1:0] user_lane_q;
  reg     [PFD_NU*BANK_W-1:0] user_bank_q;
  reg     [       PFD_NU-1:0] user_mode_q;
  reg     [       PFD_NU-1:0] user_soft_q;
  reg     [        LANES-1:0] soft_next_q;

  wire    [        LANES-1:0] lane_free;
  wire    [        LANES-1:0] lane_start;
  wire    [ LANES*USER_W-1:0] lane_start_user;
  wire    [ LANES*BANK_W-1:0] lane_start_bank;
  wire    [        LANES-1:0] lane_start_mode;
  wire    [        LANES-1:0] lane_rd;
  wire    [        LANES-1:0] lane_ready;
  wire    [ LANES*BANK_W-1:0] lane_bank;
  wire    [  LANES*INV_W-1:0] lane_inv_data;
  wire    [        LANES-1:0] lane_busy;
  wire    [        LANES-1:0] lane_perr;
  wire    [    PFD_BANKS-1:0] bank_hold;
  wire                        perm_perr;
  wire                        gather_perr;
  wire                        bank_perr;

  wire                        assign_take = sch_assign_valid && ilv_assign_ready;

  integer                     l;
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      user_lane_q <= {PFD_NU{1'b0}};
      user_bank_q <= {(PFD_NU * BANK_W) {1'b0}};
      user_mode_q <= {PFD_NU{1'b0}};
      user_soft_q <= {PFD_NU{1'b0}};
      soft_next_q <= {LANES{1'b0}};
    end else if (flush_q) begin
      user_lane_q <= {PFD_NU{1'b0}};
      user_bank_q <= {(PFD_NU * BANK_W) {1'b0}};
      user_mode_q <= {PFD_NU{1'b0}};
      user_soft_q <= {PFD_NU{1'b0}};
      soft_next_q <= {LANES{1'b0}};
    end else begin
      if (assign_take) begin
        user_lane_q[sch_assign_user] <= sch_assign_lane;
        user_bank_q[sch_assign_user*BANK_W+:BANK_W] <= sch_assign_bank;
        user_mode_q[sch_assign_user] <= sch_assign_mode;
      end
      for (l = 0; l < LANES; l = l + 1) begin
        if (lane_start[l]) begin
          user_soft_q[lane_start_user[l*USER_W+:USER_W]] <= soft_next_q[l];
          soft_next_q[l] <= !soft_next_q[l];
        end
      end
    end
  end

  // no assignment in reset or in the first cycle after it
  reg open_q;
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign ilv_assign_ready = open_q && !flush_q && lane_free[sch_assign_lane];

  // permutation banks
  wire                   gather_fwd_start;
  wire [     BANK_W-1:0] gather_fwd_start_bank;
  wire                   gather_fwd_start_mode;
  wire                   gather_fwd_rd;
  wire                   gather_fwd_ready;
  wire [     BANK_W-1:0] gather_fwd_bank;
  wire [PARTS*POS_W-1:0] gather_fwd_data;
  wire                   gather_busy;
  wire [            3:0] gather_soft_busy;

  pfd_ilv_perm u_perm (
      .clk               (clk),
      .rst_n             (rst_local_n[RST_PERM]),
      .flush             (sch_flush),
      .ctl_perm_cfg_valid(ctl_perm_cfg_valid),
      .ctl_perm_bank     (ctl_perm_bank),
      .ctl_perm_kind     (ctl_perm_kind),
      .ctl_perm_wr_valid (ctl_perm_wr_valid),
      .ctl_perm_waddr    (ctl_perm_waddr),
      .ctl_perm_wdata    (ctl_perm_wdata),
      .ctl_perm_commit   (ctl_perm_commit),
      .perm_busy         (ilv_perm_busy),
      .perm_valid        (ilv_perm_valid),
      .perm_kind         (ilv_perm_kind),
      .perm_fail         (ilv_perm_fail),
      .perm_rebuild      (ilv_perm_rebuild),
      .perm_build_bank   (ilv_build_bank),
      .bank_hold         (bank_hold),
      .lane_start        (lane_start),
      .lane_start_bank   (lane_start_bank),
      .lane_start_mode   (lane_start_mode),
      .lane_rd           (lane_rd),
      .lane_ready        (lane_ready),
      .lane_data         (lane_inv_data),
      .lane_bank         (lane_bank),
      .lane_busy         (lane_busy),
      .gather_start      (gather_fwd_start),
      .gather_start_bank (gather_fwd_start_bank),
      .gather_start_mode (gather_fwd_start_mode),
      .gather_rd         (gather_fwd_rd),
      .gather_ready      (gather_fwd_ready),
      .gather_data       (gather_fwd_data),
      .gather_bank       (gather_fwd_bank),
      .gather_busy       (gather_busy),
      .perr              (bank_perr)
  );

  // a gather that starts on an invalid bank counts as a bank error
  assign perm_perr = bank_perr || gather_perr;

  // decoder lanes and their soft-value buffers
  wire [             PARTS-1:0] gather_soft_rd;
  wire                          gather_soft_lane;
  wire                          gather_soft_buf;
  wire [      PARTS*STEP_W-1:0] gather_soft_addr;
  wire [LANES*PARTS*SOFT_W-1:0] soft_data;
  wire [             LANES-1:0] soft_perr;
  reg                           soft_read_lane_q;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      pfd_ilv_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_local_n[RST_LANE+g]),
          .flush       (sch_flush),
          .assign_valid(assign_take && sch_assign_lane == g),
          .assign_user (sch_assign_user),
          .assign_bank (sch_assign_bank),
          .assign_mode (sch_assign_mode),
          .assign_free (lane_free[g]),
          .llr_valid   (map_llr_valid),
          .llr_addr    (map_llr_addr),
          .llr_user    (map_llr_user),
          .llr_data    (map_llr_data),
          .llr_last    (map_llr_last),
          .bank_hold   (bank_hold),
          .bank_valid  (ilv_perm_valid),
          .soft_hold   (gather_soft_busy[2*g+soft_next_q[g]]),
          .start       (lane_start[g]),
          .start_user  (lane_start_user[g*USER_W+:USER_W]),
          .start_bank  (lane_start_bank[g*BANK_W+:BANK_W]),
          .start_mode  (lane_start_mode[g]),
          .tinv_rd     (lane_rd[g]),
          .tinv_ready  (lane_ready[g]),
          .tinv_bank   (lane_bank[g*BANK_W+:BANK_W]),
          .tinv_data   (lane_inv_data[g*INV_W+:INV_W]),
          .busy        (lane_busy[g]),
          .dec_valid   (ilv_dec_valid[g]),
          .dec_ready   (ilv_dec_ready[g]),
          .dec_data    (ilv_dec_data[g*METRIC_W+:METRIC_W]),
          .dec_first   (ilv_dec_first[g]),
          .dec_last    (ilv_dec_last[g]),
          .dec_user    (ilv_dec_user[g*USER_W+:USER_W]),
          .dec_mode    (ilv_dec_mode[g]),
          .perr        (lane_perr[g])
      );

      pfd_ilv_soft u_soft (
          .clk     (clk),
          .rst_n   (rst_local_n[RST_SOFT+g]),
          .flush   (flush_q),
          .sv_valid(map_sv_valid[g]),
          .sv_step (map_sv_step[g*STEP_W+:STEP_W]),
          .sv_data (map_sv_data[g*SOFT_W+:SOFT_W]),
          .rd_en   (gather_soft_lane == g ? gather_soft_rd : {PARTS{1'b0}}),
          .rd_buf  (gather_soft_buf),
          .rd_addr (gather_soft_addr),
          .rd_data (soft_data[g*PARTS*SOFT_W+:PARTS*SOFT_W]),
          .perr    (soft_perr[g])
      );
    end
  endgenerate

  // gather
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      soft_read_lane_q <= 1'b0;
    end else if (flush_q) begin
      soft_read_lane_q <= 1'b0;
    end else if (|gather_soft_rd) begin
      soft_read_lane_q <= gather_soft_lane;
    end
  end

  wire gather_valid;
  wire gather_last;

  pfd_ilv_gather u_gather (
      .clk           (clk),
      .rst_n         (rst_local_n[RST_GATHER]),
      .flush         (sch_flush),
      .start         (sch_gather_start && !flush_q),
      .start_lane    (user_lane_q[sch_gather_user]),
      .start_buf     (user_soft_q[sch_gather_user]),
      .start_bank    (user_bank_q[sch_gather_user*BANK_W+:BANK_W]),
      .start_mode    (user_mode_q[sch_gather_user]),
      .bank_hold     (bank_hold),
      .bank_valid    (ilv_perm_valid),
      .fwd_start     (gather_fwd_start),
      .fwd_start_bank(gather_fwd_start_bank),
      .fwd_start_mode(gather_fwd_start_mode),
      .fwd_rd        (gather_fwd_rd),
      .fwd_ready     (gather_fwd_ready),
      .fwd_bank      (gather_fwd_bank),
      .fwd_data      (gather_fwd_data),
      .busy          (gather_busy),
      .soft_busy     (gather_soft_busy),
      .soft_rd       (gather_soft_rd),
      .soft_lane     (gather_soft_lane),
      .soft_buf      (gather_soft_buf),
      .soft_addr     (gather_soft_addr),
      .soft_data     (soft_data[soft_read_lane_q*PARTS*SOFT_W+:PARTS*SOFT_W]),
      .gather_valid  (gather_valid),
      .gather_addr   (ilv_gather_addr),
      .gather_data   (ilv_gather_data),
      .gather_last   (gather_last),
      .perr          (gather_perr)
  );

  assign ilv_gather_valid = gather_valid && !flush_q;
  assign ilv_gather_last  = gather_last && !flush_q;

  // parity errors of every buffer, one pulse per cycle
  reg perr_q;
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= perm_perr || |lane_perr || |soft_perr;
    end
  end

  assign ilv_perr = perr_q;

endmodule
