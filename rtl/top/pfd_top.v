module pfd_top (
    clk,
    rst_n,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awaddr,
    s_axi_awprot,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_araddr,
    s_axi_arprot,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rdata,
    s_axi_rresp,
    s_axis_ant0_tvalid,
    s_axis_ant0_tready,
    s_axis_ant0_tdata,
    s_axis_ant0_tuser,
    s_axis_ant0_tlast,
    s_axis_ant1_tvalid,
    s_axis_ant1_tready,
    s_axis_ant1_tdata,
    s_axis_ant1_tuser,
    s_axis_ant1_tlast,
    s_axis_ant2_tvalid,
    s_axis_ant2_tready,
    s_axis_ant2_tdata,
    s_axis_ant2_tuser,
    s_axis_ant2_tlast,
    s_axis_ant3_tvalid,
    s_axis_ant3_tready,
    s_axis_ant3_tdata,
    s_axis_ant3_tuser,
    s_axis_ant3_tlast,
    s_axis_est_tvalid,
    s_axis_est_tready,
    s_axis_est_tdata,
    s_axis_est_tuser,
    s_axis_est_tlast,
    m_axis_bits_tvalid,
    m_axis_bits_tready,
    m_axis_bits_tdata,
    m_axis_bits_tlast,
    m_axis_status_tvalid,
    m_axis_status_tready,
    m_axis_status_tdata,
    m_axis_status_tlast,
    irq
);

  `include "pfd_defs.vh"

  localparam integer SAMPLE_W = 2 * PFD_SAMPLE_W;
  localparam integer EST_DATA_W = 2 * PFD_EST_W;
  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer POS_W = PFD_LOG2N;
  localparam integer USER_W = 3;
  localparam integer LANES = 2;
  localparam integer CODE_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer BANK_W = 4;
  localparam integer TRELLIS_W = 16;
  localparam integer STEP_W = 10;
  localparam integer LLR_BUS_W = 32;
  localparam integer LANE_PAIR_W = 16;
  localparam integer APP_BUS_W = (1 << CODE_W) * PFD_APP_W;

  input wire clk;
  input wire rst_n;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [PFD_AXIL_ADDR_W-1:0] s_axi_awaddr;
  input wire [2:0] s_axi_awprot;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [PFD_AXIL_DATA_W-1:0] s_axi_wdata;
  input wire [PFD_AXIL_DATA_W/8-1:0] s_axi_wstrb;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [PFD_AXIL_ADDR_W-1:0] s_axi_araddr;
  input wire [2:0] s_axi_arprot;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [PFD_AXIL_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  input wire s_axis_ant0_tvalid;
  output wire s_axis_ant0_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant0_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant0_tuser;
  input wire s_axis_ant0_tlast;
  input wire s_axis_ant1_tvalid;
  output wire s_axis_ant1_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant1_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant1_tuser;
  input wire s_axis_ant1_tlast;
  input wire s_axis_ant2_tvalid;
  output wire s_axis_ant2_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant2_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant2_tuser;
  input wire s_axis_ant2_tlast;
  input wire s_axis_ant3_tvalid;
  output wire s_axis_ant3_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant3_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant3_tuser;
  input wire s_axis_ant3_tlast;
  input wire s_axis_est_tvalid;
  output wire s_axis_est_tready;
  input wire [EST_DATA_W-1:0] s_axis_est_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_est_tuser;
  input wire s_axis_est_tlast;
  output wire m_axis_bits_tvalid;
  input wire m_axis_bits_tready;
  output wire [PFD_BITS_W-1:0] m_axis_bits_tdata;
  output wire m_axis_bits_tlast;
  output wire m_axis_status_tvalid;
  input wire m_axis_status_tready;
  output wire [PFD_STATUS_W-1:0] m_axis_status_tdata;
  output wire m_axis_status_tlast;
  output wire irq;

  // reset release
  wire rst_sync_n;

  pfd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // pfd_ctl outputs
  wire ctl_enable;
  wire [PFD_FLOOR_W-1:0] ctl_pivot_floor;
  wire ctl_job_valid;
  wire [PFD_DESC_W-1:0] ctl_job_desc;
  wire ctl_abort_valid;
  wire ctl_abort_all;
  wire [PFD_TAG_W-1:0] ctl_abort_tag;
  wire [31:0] ctl_rx_timeout;
  wire [31:0] ctl_proc_timeout;
  wire ctl_perm_cfg_valid;
  wire [BANK_W-1:0] ctl_perm_bank;
  wire ctl_perm_kind;
  wire ctl_perm_wr_valid;
  wire [PFD_LOG2N:0] ctl_perm_waddr;
  wire [PFD_LOG2N:0] ctl_perm_wdata;
  wire ctl_perm_commit;
  wire ctl_trellis_wr_valid;
  wire ctl_trellis_table;
  wire [3:0] ctl_trellis_state;
  wire [2:0] ctl_trellis_branch;
  wire [TRELLIS_W-1:0] ctl_trellis_wdata;

  // pfd_fft outputs
  wire fft_rx_done;
  wire fft_rx_slot;
  wire [CODE_W-1:0] fft_rx_code;
  wire [SHIFT_W-1:0] fft_rx_shift;
  wire [31:0] fft_rx_age;
  wire fft_rx_captured;
  wire [1:0] fft_rx_beat;
  wire fft_fwd_idle;
  wire fft_fwd_valid;
  wire [BEAT_W-1:0] fft_fwd_addr;
  wire [PFD_PAIR_W-1:0] fft_fwd_data;
  wire fft_fwd_last;
  wire fft_inv_valid;
  wire [BEAT_W-1:0] fft_inv_addr;
  wire [PFD_PAIR_W-1:0] fft_inv_data;
  wire fft_inv_last;
  wire [1:0] fft_inv_sat;
  wire fft_perr;

  // pfd_slv outputs
  wire slv_out_valid;
  wire [POS_W-1:0] slv_out_pos;
  wire [PFD_X_BUS_W-1:0] slv_out_x;
  wire [PFD_NORM_W-1:0] slv_out_r;
  wire [2:0] slv_out_clamps;
  wire slv_q0_valid;
  wire [PFD_Q0_BUS_W-1:0] slv_q0;

  // pfd_ic outputs
  wire ic_y_valid;
  wire [POS_W-1:0] ic_y_pos;
  wire [PFD_Y_BUS_W-1:0] ic_y_data;
  wire ic_sh_valid;
  wire [PFD_SH_BUS_W-1:0] ic_sh;
  wire ic_perr;
  wire ic_tz_valid;
  wire [BEAT_W-1:0] ic_tz_addr;
  wire [USER_W-1:0] ic_tz_user;
  wire [PFD_PAIR_W-1:0] ic_tz_data;
  wire ic_tz_last;

  // pfd_map outputs
  wire map_llr_valid;
  wire [BEAT_W-1:0] map_llr_addr;
  wire [USER_W-1:0] map_llr_user;
  wire [LLR_BUS_W-1:0] map_llr_data;
  wire map_llr_last;
  wire [LANES-1:0] map_sv_valid;
  wire [LANES*STEP_W-1:0] map_sv_step;
  wire [LANES*2*PFD_SV_W-1:0] map_sv_data;
  wire [LANES-1:0] map_var_valid;
  wire [LANES*USER_W-1:0] map_var_user;
  wire [LANES*PFD_VAR_W-1:0] map_var;
  wire [LANES*PFD_SV_W-1:0] map_sv_peak;

  // pfd_ilv outputs
  wire ilv_perm_busy;
  wire [PFD_BANKS-1:0] ilv_perm_valid;
  wire [PFD_BANKS-1:0] ilv_perm_kind;
  wire ilv_perm_fail;
  wire ilv_perm_rebuild;
  wire [BANK_W-1:0] ilv_build_bank;
  wire ilv_assign_ready;
  wire [LANES-1:0] ilv_dec_valid;
  wire [LANES*LANE_PAIR_W-1:0] ilv_dec_data;
  wire [LANES-1:0] ilv_dec_first;
  wire [LANES-1:0] ilv_dec_last;
  wire [LANES*USER_W-1:0] ilv_dec_user;
  wire [LANES-1:0] ilv_dec_mode;
  wire ilv_gather_valid;
  wire [BEAT_W-1:0] ilv_gather_addr;
  wire [PFD_PAIR_W-1:0] ilv_gather_data;
  wire ilv_gather_last;
  wire ilv_perr;

  // pfd_dec outputs
  wire [LANES-1:0] ilv_dec_ready;
  wire [LANES-1:0] dec_ext_valid;
  wire [LANES*STEP_W-1:0] dec_ext_step;
  wire [LANES*LANE_PAIR_W-1:0] dec_ext_data;
  wire [LANES*APP_BUS_W-1:0] dec_app_data;
  wire [LANES*USER_W-1:0] dec_ext_user;
  wire [LANES-1:0] dec_ext_last;
  wire [LANES-1:0] dec_done_valid;
  wire [LANES*USER_W-1:0] dec_done_user;
  wire [LANES-1:0] dec_done_crc;
  wire dec_bits_idle;
  wire dec_bits_valid;
  wire dec_perr;
  wire [2*TRELLIS_W-1:0] dec_trellis_rdata;

  // pfd_sch outputs
  wire sch_job_take;
  wire sch_job_waiting;
  wire sch_retire_valid;
  wire [CODE_W-1:0] sch_retire_code;
  wire [PFD_NU-1:0] sch_retire_crc;
  wire [4*PFD_NU-1:0] sch_retire_iters;
  wire [15:0] sch_retire_pivots;
  wire [31:0] sch_retire_cycles;
  wire sch_parity_err;
  wire sch_busy_rx;
  wire sch_busy_proc;
  wire sch_bind_valid;
  wire sch_bind_slot;
  wire sch_rx_stop;
  wire sch_rx_stop_slot;
  wire sch_dec_drop;
  wire sch_flush;
  wire [PFD_BLOCK_W-1:0] sch_bind_block;
  wire [PFD_NA-1:0] sch_bind_mask;
  wire [7:0] sch_bind_prefix;
  wire sch_fwd_start;
  wire sch_fwd_src;
  wire sch_fwd_slot;
  wire [1:0] sch_fwd_ant;
  wire [SHIFT_W-1:0] sch_fwd_shift;
  wire sch_slot_release;
  wire sch_slot_release_slot;
  wire sch_inv_valid;
  wire [PFD_YPAIR_W-1:0] sch_inv_data;
  wire sch_inv_last;
  wire [PFD_SHIFT_W-1:0] sch_inv_sh;
  wire sch_pass_valid;
  wire [POS_W-1:0] sch_pass_pos;
  wire sch_pass_first;
  wire sch_pass_last;
  wire [PFD_H_BUS_W-1:0] sch_pass_h;
  wire [PFD_NU-1:0] sch_pass_users;
  wire [PFD_NA-1:0] sch_pass_ants;
  wire [PFD_N0_W-1:0] sch_pass_n0;
  wire [PFD_VAR_BUS_W-1:0] sch_pass_var;
  wire [PFD_R_BUS_W-1:0] sch_pass_r;
  wire [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  wire [PFD_NU-1:0] sch_pass_fb;
  wire [PFD_EH_W-1:0] sch_pass_eh;
  wire [SHIFT_W-1:0] sch_pass_s;
  wire [PFD_NU*SHIFT_W-1:0] sch_pass_sv;
  wire sch_tz_valid;
  wire [BEAT_W-1:0] sch_tz_addr;
  wire [USER_W-1:0] sch_tz_user;
  wire [PFD_PAIR_W-1:0] sch_tz_z;
  wire [PFD_PAIR_W-1:0] sch_tz_vbar;
  wire [PFD_GAIN_W-1:0] sch_tz_q0;
  wire [PFD_SHIFT_W-1:0] sch_tz_sh;
  wire sch_tz_last;
  wire sch_ctx_valid;
  wire [USER_W-1:0] sch_ctx_user;
  wire sch_ctx_mode;
  wire [PFD_GAIN_W-1:0] sch_ctx_q0;
  wire [PFD_VAR_W-1:0] sch_ctx_var;
  wire [PFD_SHIFT_W-1:0] sch_ctx_sh;
  wire sch_assign_valid;
  wire [USER_W-1:0] sch_assign_user;
  wire sch_assign_lane;
  wire [BANK_W-1:0] sch_assign_bank;
  wire sch_assign_mode;
  wire sch_gather_start;
  wire [USER_W-1:0] sch_gather_user;
  wire [LANES-1:0] sch_rel_valid;
  wire [LANES-1:0] sch_rel_send;
  wire [LANES*PFD_BITS_W-1:0] sch_rel_header;

  // registers, job queue and status records
  pfd_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .m_axis_status_tvalid(m_axis_status_tvalid),
      .m_axis_status_tready(m_axis_status_tready),
      .m_axis_status_tdata (m_axis_status_tdata),
      .m_axis_status_tlast (m_axis_status_tlast),
      .irq                 (irq),
      .ctl_enable          (ctl_enable),
      .ctl_pivot_floor     (ctl_pivot_floor),
      .ctl_job_valid       (ctl_job_valid),
      .ctl_job_desc        (ctl_job_desc),
      .sch_job_take        (sch_job_take),
      .sch_retire_valid    (sch_retire_valid),
      .sch_retire_code     (sch_retire_code),
      .sch_retire_crc      (sch_retire_crc),
      .sch_retire_iters    (sch_retire_iters),
      .sch_retire_pivots   (sch_retire_pivots),
      .sch_retire_cycles   (sch_retire_cycles),
      .ctl_abort_valid     (ctl_abort_valid),
      .ctl_abort_all       (ctl_abort_all),
      .ctl_abort_tag       (ctl_abort_tag),
      .ctl_rx_timeout      (ctl_rx_timeout),
      .ctl_proc_timeout    (ctl_proc_timeout),
      .ctl_perm_cfg_valid  (ctl_perm_cfg_valid),
      .ctl_perm_bank       (ctl_perm_bank),
      .ctl_perm_kind       (ctl_perm_kind),
      .ctl_perm_wr_valid   (ctl_perm_wr_valid),
      .ctl_perm_waddr      (ctl_perm_waddr),
      .ctl_perm_wdata      (ctl_perm_wdata),
      .ctl_perm_commit     (ctl_perm_commit),
      .ilv_perm_busy       (ilv_perm_busy),
      .ilv_perm_valid      (ilv_perm_valid),
      .ilv_perm_kind       (ilv_perm_kind),
      .ilv_perm_fail       (ilv_perm_fail),
      .ilv_perm_rebuild    (ilv_perm_rebuild),
      .ilv_build_bank      (ilv_build_bank),
      .ctl_trellis_wr_valid(ctl_trellis_wr_valid),
      .ctl_trellis_table   (ctl_trellis_table),
      .ctl_trellis_state   (ctl_trellis_state),
      .ctl_trellis_branch  (ctl_trellis_branch),
      .ctl_trellis_wdata   (ctl_trellis_wdata),
      .dec_trellis_rdata   (dec_trellis_rdata),
      .sch_parity_err      (sch_parity_err),
      .fft_inv_sat         (fft_inv_sat),
      .sch_busy_rx         (sch_busy_rx),
      .sch_busy_proc       (sch_busy_proc)
  );

  // sample framers, sample slots and the two transform engines
  pfd_fft u_fft (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .sch_flush            (sch_flush),
      .s_axis_ant0_tvalid   (s_axis_ant0_tvalid),
      .s_axis_ant0_tready   (s_axis_ant0_tready),
      .s_axis_ant0_tdata    (s_axis_ant0_tdata),
      .s_axis_ant0_tuser    (s_axis_ant0_tuser),
      .s_axis_ant0_tlast    (s_axis_ant0_tlast),
      .s_axis_ant1_tvalid   (s_axis_ant1_tvalid),
      .s_axis_ant1_tready   (s_axis_ant1_tready),
      .s_axis_ant1_tdata    (s_axis_ant1_tdata),
      .s_axis_ant1_tuser    (s_axis_ant1_tuser),
      .s_axis_ant1_tlast    (s_axis_ant1_tlast),
      .s_axis_ant2_tvalid   (s_axis_ant2_tvalid),
      .s_axis_ant2_tready   (s_axis_ant2_tready),
      .s_axis_ant2_tdata    (s_axis_ant2_tdata),
      .s_axis_ant2_tuser    (s_axis_ant2_tuser),
      .s_axis_ant2_tlast    (s_axis_ant2_tlast),
      .s_axis_ant3_tvalid   (s_axis_ant3_tvalid),
      .s_axis_ant3_tready   (s_axis_ant3_tready),
      .s_axis_ant3_tdata    (s_axis_ant3_tdata),
      .s_axis_ant3_tuser    (s_axis_ant3_tuser),
      .s_axis_ant3_tlast    (s_axis_ant3_tlast),
      .ctl_enable           (ctl_enable),
      .sch_job_waiting      (sch_job_waiting),
      .sch_bind_valid       (sch_bind_valid),
      .sch_bind_slot        (sch_bind_slot),
      .sch_bind_block       (sch_bind_block),
      .sch_bind_mask        (sch_bind_mask),
      .sch_bind_prefix      (sch_bind_prefix),
      .fft_rx_done          (fft_rx_done),
      .fft_rx_slot          (fft_rx_slot),
      .fft_rx_code          (fft_rx_code),
      .fft_rx_shift         (fft_rx_shift),
      .fft_rx_age           (fft_rx_age),
      .fft_rx_captured      (fft_rx_captured),
      .fft_rx_beat          (fft_rx_beat),
      .sch_rx_stop          (sch_rx_stop),
      .sch_rx_stop_slot     (sch_rx_stop_slot),
      .sch_fwd_start        (sch_fwd_start),
      .sch_fwd_src          (sch_fwd_src),
      .sch_fwd_slot         (sch_fwd_slot),
      .sch_fwd_ant          (sch_fwd_ant),
      .sch_fwd_shift        (sch_fwd_shift),
      .fft_fwd_idle         (fft_fwd_idle),
      .ilv_gather_valid     (ilv_gather_valid),
      .ilv_gather_data      (ilv_gather_data),
      .fft_fwd_valid        (fft_fwd_valid),
      .fft_fwd_addr         (fft_fwd_addr),
      .fft_fwd_data         (fft_fwd_data),
      .fft_fwd_last         (fft_fwd_last),
      .sch_slot_release     (sch_slot_release),
      .sch_slot_release_slot(sch_slot_release_slot),
      .sch_inv_valid        (sch_inv_valid),
      .sch_inv_data         (sch_inv_data),
      .sch_inv_last         (sch_inv_last),
      .sch_inv_sh           (sch_inv_sh),
      .fft_inv_valid        (fft_inv_valid),
      .fft_inv_addr         (fft_inv_addr),
      .fft_inv_data         (fft_inv_data),
      .fft_inv_last         (fft_inv_last),
      .fft_inv_sat          (fft_inv_sat),
      .fft_perr             (fft_perr)
  );

  // solver lanes
  pfd_slv u_slv (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sch_flush      (sch_flush),
      .sch_pass_valid (sch_pass_valid),
      .sch_pass_pos   (sch_pass_pos),
      .sch_pass_first (sch_pass_first),
      .sch_pass_last  (sch_pass_last),
      .sch_pass_h     (sch_pass_h),
      .sch_pass_users (sch_pass_users),
      .sch_pass_ants  (sch_pass_ants),
      .sch_pass_n0    (sch_pass_n0),
      .sch_pass_var   (sch_pass_var),
      .ctl_pivot_floor(ctl_pivot_floor),
      .slv_out_valid  (slv_out_valid),
      .slv_out_pos    (slv_out_pos),
      .slv_out_x      (slv_out_x),
      .slv_out_r      (slv_out_r),
      .slv_out_clamps (slv_out_clamps),
      .slv_q0_valid   (slv_q0_valid),
      .slv_q0         (slv_q0)
  );

  // interference cancellation, combining and bias
  pfd_ic u_ic (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sch_flush     (sch_flush),
      .sch_pass_valid(sch_pass_valid),
      .sch_pass_first(sch_pass_first),
      .sch_pass_last (sch_pass_last),
      .sch_pass_h    (sch_pass_h),
      .sch_pass_users(sch_pass_users),
      .sch_pass_ants (sch_pass_ants),
      .sch_pass_r    (sch_pass_r),
      .sch_pass_vbar (sch_pass_vbar),
      .sch_pass_fb   (sch_pass_fb),
      .sch_pass_eh   (sch_pass_eh),
      .sch_pass_s    (sch_pass_s),
      .sch_pass_sv   (sch_pass_sv),
      .slv_out_valid (slv_out_valid),
      .slv_out_pos   (slv_out_pos),
      .slv_out_x     (slv_out_x),
      .slv_out_r     (slv_out_r),
      .slv_q0_valid  (slv_q0_valid),
      .slv_q0        (slv_q0),
      .ic_y_valid    (ic_y_valid),
      .ic_y_pos      (ic_y_pos),
      .ic_y_data     (ic_y_data),
      .ic_sh_valid   (ic_sh_valid),
      .ic_sh         (ic_sh),
      .ic_perr       (ic_perr),
      .sch_tz_valid  (sch_tz_valid),
      .sch_tz_addr   (sch_tz_addr),
      .sch_tz_user   (sch_tz_user),
      .sch_tz_z      (sch_tz_z),
      .sch_tz_vbar   (sch_tz_vbar),
      .sch_tz_q0     (sch_tz_q0),
      .sch_tz_sh     (sch_tz_sh),
      .sch_tz_last   (sch_tz_last),
      .ic_tz_valid   (ic_tz_valid),
      .ic_tz_addr    (ic_tz_addr),
      .ic_tz_user    (ic_tz_user),
      .ic_tz_data    (ic_tz_data),
      .ic_tz_last    (ic_tz_last)
  );

  // metrics and soft values
  pfd_map u_map (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .sch_flush    (sch_flush),
      .sch_ctx_valid(sch_ctx_valid),
      .sch_ctx_user (sch_ctx_user),
      .sch_ctx_mode (sch_ctx_mode),
      .sch_ctx_q0   (sch_ctx_q0),
      .sch_ctx_var  (sch_ctx_var),
      .sch_ctx_sh   (sch_ctx_sh),
      .ic_tz_valid  (ic_tz_valid),
      .ic_tz_addr   (ic_tz_addr),
      .ic_tz_user   (ic_tz_user),
      .ic_tz_data   (ic_tz_data),
      .ic_tz_last   (ic_tz_last),
      .map_llr_valid(map_llr_valid),
      .map_llr_addr (map_llr_addr),
      .map_llr_user (map_llr_user),
      .map_llr_data (map_llr_data),
      .map_llr_last (map_llr_last),
      .dec_ext_valid(dec_ext_valid),
      .dec_ext_step (dec_ext_step),
      .dec_ext_data (dec_ext_data),
      .dec_ext_user (dec_ext_user),
      .dec_ext_last (dec_ext_last),
      .dec_app_data (dec_app_data),
      .map_sv_valid (map_sv_valid),
      .map_sv_step  (map_sv_step),
      .map_sv_data  (map_sv_data),
      .map_var_valid(map_var_valid),
      .map_var_user (map_var_user),
      .map_var      (map_var),
      .map_sv_peak  (map_sv_peak)
  );

  // permutation banks, lane buffers and the feedback gather
  pfd_ilv u_ilv (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .sch_flush         (sch_flush),
      .ctl_perm_cfg_valid(ctl_perm_cfg_valid),
      .ctl_perm_bank     (ctl_perm_bank),
      .ctl_perm_kind     (ctl_perm_kind),
      .ctl_perm_wr_valid (ctl_perm_wr_valid),
      .ctl_perm_waddr    (ctl_perm_waddr),
      .ctl_perm_wdata    (ctl_perm_wdata),
      .ctl_perm_commit   (ctl_perm_commit),
      .ilv_perm_busy     (ilv_perm_busy),
      .ilv_perm_valid    (ilv_perm_valid),
      .ilv_perm_kind     (ilv_perm_kind),
      .ilv_perm_fail     (ilv_perm_fail),
      .ilv_perm_rebuild  (ilv_perm_rebuild),
      .ilv_build_bank    (ilv_build_bank),
      .sch_assign_valid  (sch_assign_valid),
      .sch_assign_user   (sch_assign_user),
      .sch_assign_lane   (sch_assign_lane),
      .sch_assign_bank   (sch_assign_bank),
      .sch_assign_mode   (sch_assign_mode),
      .ilv_assign_ready  (ilv_assign_ready),
      .map_llr_valid     (map_llr_valid),
      .map_llr_addr      (map_llr_addr),
      .map_llr_user      (map_llr_user),
      .map_llr_data      (map_llr_data),
      .map_llr_last      (map_llr_last),
      .ilv_dec_valid     (ilv_dec_valid),
      .ilv_dec_ready     (ilv_dec_ready),
      .ilv_dec_data      (ilv_dec_data),
      .ilv_dec_first     (ilv_dec_first),
      .ilv_dec_last      (ilv_dec_last),
      .ilv_dec_user      (ilv_dec_user),
      .ilv_dec_mode      (ilv_dec_mode),
      .map_sv_valid      (map_sv_valid),
      .map_sv_step       (map_sv_step),
      .map_sv_data       (map_sv_data),
      .sch_gather_start  (sch_gather_start),
      .sch_gather_user   (sch_gather_user),
      .ilv_gather_valid  (ilv_gather_valid),
      .ilv_gather_addr   (ilv_gather_addr),
      .ilv_gather_data   (ilv_gather_data),
      .ilv_gather_last   (ilv_gather_last),
      .ilv_perr          (ilv_perr)
  );

  // decoder lanes and the bit packets
  pfd_dec u_dec (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .sch_flush           (sch_flush),
      .ilv_dec_valid       (ilv_dec_valid),
      .ilv_dec_ready       (ilv_dec_ready),
      .ilv_dec_data        (ilv_dec_data),
      .ilv_dec_first       (ilv_dec_first),
      .ilv_dec_last        (ilv_dec_last),
      .ilv_dec_user        (ilv_dec_user),
      .ilv_dec_mode        (ilv_dec_mode),
      .dec_ext_valid       (dec_ext_valid),
      .dec_ext_step        (dec_ext_step),
      .dec_ext_data        (dec_ext_data),
      .dec_app_data        (dec_app_data),
      .dec_ext_user        (dec_ext_user),
      .dec_ext_last        (dec_ext_last),
      .dec_done_valid      (dec_done_valid),
      .dec_done_user       (dec_done_user),
      .dec_done_crc        (dec_done_crc),
      .sch_rel_valid       (sch_rel_valid),
      .sch_rel_send        (sch_rel_send),
      .sch_rel_header      (sch_rel_header),
      .dec_bits_idle       (dec_bits_idle),
      .dec_bits_valid      (dec_bits_valid),
      .sch_dec_drop        (sch_dec_drop),
      .dec_perr            (dec_perr),
      .ctl_trellis_wr_valid(ctl_trellis_wr_valid),
      .ctl_trellis_table   (ctl_trellis_table),
      .ctl_trellis_state   (ctl_trellis_state),
      .ctl_trellis_branch  (ctl_trellis_branch),
      .ctl_trellis_wdata   (ctl_trellis_wdata),
      .dec_trellis_rdata   (dec_trellis_rdata),
      .m_axis_bits_tvalid  (m_axis_bits_tvalid),
      .m_axis_bits_tready  (m_axis_bits_tready),
      .m_axis_bits_tdata   (m_axis_bits_tdata),
      .m_axis_bits_tlast   (m_axis_bits_tlast)
  );

  // estimates, block buffers and sequencing
  pfd_sch u_sch (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axis_est_tvalid    (s_axis_est_tvalid),
      .s_axis_est_tready    (s_axis_est_tready),
      .s_axis_est_tdata     (s_axis_est_tdata),
      .s_axis_est_tuser     (s_axis_est_tuser),
      .s_axis_est_tlast     (s_axis_est_tlast),
      .ctl_enable           (ctl_enable),
      .ctl_job_valid        (ctl_job_valid),
      .ctl_job_desc         (ctl_job_desc),
      .sch_job_take         (sch_job_take),
      .sch_job_waiting      (sch_job_waiting),
      .sch_retire_valid     (sch_retire_valid),
      .sch_retire_code      (sch_retire_code),
      .sch_retire_crc       (sch_retire_crc),
      .sch_retire_iters     (sch_retire_iters),
      .sch_retire_pivots    (sch_retire_pivots),
      .sch_retire_cycles    (sch_retire_cycles),
      .ctl_abort_valid      (ctl_abort_valid),
      .ctl_abort_all        (ctl_abort_all),
      .ctl_abort_tag        (ctl_abort_tag),
      .ctl_rx_timeout       (ctl_rx_timeout),
      .ctl_proc_timeout     (ctl_proc_timeout),
      .sch_parity_err       (sch_parity_err),
      .sch_busy_rx          (sch_busy_rx),
      .sch_busy_proc        (sch_busy_proc),
      .sch_bind_valid       (sch_bind_valid),
      .sch_bind_slot        (sch_bind_slot),
      .sch_bind_block       (sch_bind_block),
      .sch_bind_mask        (sch_bind_mask),
      .sch_bind_prefix      (sch_bind_prefix),
      .fft_rx_done          (fft_rx_done),
      .fft_rx_slot          (fft_rx_slot),
      .fft_rx_code          (fft_rx_code),
      .fft_rx_shift         (fft_rx_shift),
      .fft_rx_age           (fft_rx_age),
      .fft_rx_captured      (fft_rx_captured),
      .fft_rx_beat          (fft_rx_beat),
      .sch_rx_stop          (sch_rx_stop),
      .sch_rx_stop_slot     (sch_rx_stop_slot),
      .sch_fwd_start        (sch_fwd_start),
      .sch_fwd_src          (sch_fwd_src),
      .sch_fwd_slot         (sch_fwd_slot),
      .sch_fwd_ant          (sch_fwd_ant),
      .sch_fwd_shift        (sch_fwd_shift),
      .fft_fwd_idle         (fft_fwd_idle),
      .fft_fwd_valid        (fft_fwd_valid),
      .fft_fwd_addr         (fft_fwd_addr),
      .fft_fwd_data         (fft_fwd_data),
      .fft_fwd_last         (fft_fwd_last),
      .sch_slot_release     (sch_slot_release),
      .sch_slot_release_slot(sch_slot_release_slot),
      .sch_inv_valid        (sch_inv_valid),
      .sch_inv_data         (sch_inv_data),
      .sch_inv_last         (sch_inv_last),
      .sch_inv_sh           (sch_inv_sh),
      .fft_inv_valid        (fft_inv_valid),
      .fft_inv_addr         (fft_inv_addr),
      .fft_inv_data         (fft_inv_data),
      .fft_inv_last         (fft_inv_last),
      .fft_perr             (fft_perr),
      .sch_pass_valid       (sch_pass_valid),
      .sch_pass_pos         (sch_pass_pos),
      .sch_pass_first       (sch_pass_first),
      .sch_pass_last        (sch_pass_last),
      .sch_pass_h           (sch_pass_h),
      .sch_pass_users       (sch_pass_users),
      .sch_pass_ants        (sch_pass_ants),
      .sch_pass_n0          (sch_pass_n0),
      .sch_pass_var         (sch_pass_var),
      .sch_pass_r           (sch_pass_r),
      .sch_pass_vbar        (sch_pass_vbar),
      .sch_pass_fb          (sch_pass_fb),
      .sch_pass_eh          (sch_pass_eh),
      .sch_pass_s           (sch_pass_s),
      .sch_pass_sv          (sch_pass_sv),
      .slv_out_valid        (slv_out_valid),
      .slv_out_clamps       (slv_out_clamps),
      .slv_q0_valid         (slv_q0_valid),
      .slv_q0               (slv_q0),
      .ic_y_valid           (ic_y_valid),
      .ic_y_pos             (ic_y_pos),
      .ic_y_data            (ic_y_data),
      .ic_sh_valid          (ic_sh_valid),
      .ic_sh                (ic_sh),
      .ic_perr              (ic_perr),
      .sch_tz_valid         (sch_tz_valid),
      .sch_tz_addr          (sch_tz_addr),
      .sch_tz_user          (sch_tz_user),
      .sch_tz_z             (sch_tz_z),
      .sch_tz_vbar          (sch_tz_vbar),
      .sch_tz_q0            (sch_tz_q0),
      .sch_tz_sh            (sch_tz_sh),
      .sch_tz_last          (sch_tz_last),
      .sch_ctx_valid        (sch_ctx_valid),
      .sch_ctx_user         (sch_ctx_user),
      .sch_ctx_mode         (sch_ctx_mode),
      .sch_ctx_q0           (sch_ctx_q0),
      .sch_ctx_var          (sch_ctx_var),
      .sch_ctx_sh           (sch_ctx_sh),
      .map_var_valid        (map_var_valid),
      .map_var_user         (map_var_user),
      .map_var              (map_var),
      .map_sv_peak          (map_sv_peak),
      .sch_assign_valid     (sch_assign_valid),
      .sch_assign_user      (sch_assign_user),
      .sch_assign_lane      (sch_assign_lane),
      .sch_assign_bank      (sch_assign_bank),
      .sch_assign_mode      (sch_assign_mode),
      .ilv_assign_ready     (ilv_assign_ready),
      .sch_gather_start     (sch_gather_start),
      .sch_gather_user      (sch_gather_user),
      .ilv_gather_valid     (ilv_gather_valid),
      .ilv_gather_addr      (ilv_gather_addr),
      .ilv_gather_data      (ilv_gather_data),
      .ilv_gather_last      (ilv_gather_last),
      .ilv_perr             (ilv_perr),
      .dec_done_valid       (dec_done_valid),
      .dec_done_user        (dec_done_user),
      .dec_done_crc         (dec_done_crc),
      .sch_rel_valid        (sch_rel_valid),
      .sch_rel_send         (sch_rel_send),
      .sch_rel_header       (sch_rel_header),
      .dec_bits_idle        (dec_bits_idle),
      .dec_bits_valid       (dec_bits_valid),
      .m_axis_bits_tready   (m_axis_bits_tready),
      .sch_dec_drop         (sch_dec_drop),
      .sch_flush            (sch_flush),
      .dec_perr             (dec_perr)
  );

endmodule
