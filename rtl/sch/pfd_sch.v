module pfd_sch (
    clk,
    rst_n,
    s_axis_est_tvalid,
    s_axis_est_tready,
    s_axis_est_tdata,
    s_axis_est_tuser,
    s_axis_est_tlast,
    ctl_enable,
    ctl_job_valid,
    ctl_job_desc,
    sch_job_take,
    sch_job_waiting,
    sch_retire_valid,
    sch_retire_code,
    sch_retire_crc,
    sch_retire_iters,
    sch_retire_pivots,
    sch_retire_cycles,
    ctl_abort_valid,
    ctl_abort_all,
    ctl_abort_tag,
    ctl_rx_timeout,
    ctl_proc_timeout,
    sch_parity_err,
    sch_busy_rx,
    sch_busy_proc,
    sch_bind_valid,
    sch_bind_slot,
    sch_bind_block,
    sch_bind_mask,
    sch_bind_prefix,
    fft_rx_done,
    fft_rx_slot,
    fft_rx_code,
    fft_rx_shift,
    fft_rx_age,
    fft_rx_captured,
    fft_rx_beat,
    sch_rx_stop,
    sch_rx_stop_slot,
    sch_fwd_start,
    sch_fwd_src,
    sch_fwd_slot,
    sch_fwd_ant,
    sch_fwd_shift,
    fft_fwd_idle,
    fft_fwd_valid,
    fft_fwd_addr,
    fft_fwd_data,
    fft_fwd_last,
    sch_slot_release,
    sch_slot_release_slot,
    sch_inv_valid,
    sch_inv_data,
    sch_inv_last,
    sch_inv_sh,
    fft_inv_valid,
    fft_inv_addr,
    fft_inv_data,
    fft_inv_last,
    fft_perr,
    sch_pass_valid,
    sch_pass_pos,
    sch_pass_first,
    sch_pass_last,
    sch_pass_h,
    sch_pass_users,
    sch_pass_ants,
    sch_pass_n0,
    sch_pass_var,
    sch_pass_r,
    sch_pass_vbar,
    sch_pass_fb,
    sch_pass_eh,
    sch_pass_s,
    sch_pass_sv,
    slv_out_valid,
    slv_out_clamps,
    slv_q0_valid,
    slv_q0,
    ic_y_valid,
    ic_y_pos,
    ic_y_data,
    ic_sh_valid,
    ic_sh,
    ic_perr,
    sch_tz_valid,
    sch_tz_addr,
    sch_tz_user,
    sch_tz_z,
    sch_tz_vbar,
    sch_tz_q0,
    sch_tz_sh,
    sch_tz_last,
    sch_ctx_valid,
    sch_ctx_user,
    sch_ctx_mode,
    sch_ctx_q0,
    sch_ctx_var,
    sch_ctx_sh,
    map_var_valid,
    map_var_user,
    map_var,
    map_sv_peak,
    sch_assign_valid,
    sch_assign_user,
    sch_assign_lane,
    sch_assign_bank,
    sch_assign_mode,
    ilv_assign_ready,
    sch_gather_start,
    sch_gather_user,
    ilv_gather_valid,
    ilv_gather_addr,
    ilv_gather_data,
    ilv_gather_last,
    ilv_perr,
    dec_done_valid,
    dec_done_user,
    dec_done_crc,
    sch_rel_valid,
    sch_rel_send,
    sch_rel_header,
    dec_bits_idle,
    dec_bits_valid,
    m_axis_bits_tready,
    sch_dec_drop,
    sch_flush,
    dec_perr
);

  `include "pfd_defs.vh"

  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;
  localparam integer CODE_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer STREAM_W = 4;
  localparam integer LANES = 2;
  localparam integer AGE_W = 32;

  input wire clk;
  input wire rst_n;
  input wire s_axis_est_tvalid;
  output wire s_axis_est_tready;
  input wire [2*PFD_EST_W-1:0] s_axis_est_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_est_tuser;
  input wire s_axis_est_tlast;
  input wire ctl_enable;
  input wire ctl_job_valid;
  input wire [PFD_DESC_W-1:0] ctl_job_desc;
  output wire sch_job_take;
  output wire sch_job_waiting;
  output wire sch_retire_valid;
  output wire [CODE_W-1:0] sch_retire_code;
  output wire [PFD_NU-1:0] sch_retire_crc;
  output wire [4*PFD_NU-1:0] sch_retire_iters;
  output wire [15:0] sch_retire_pivots;
  output wire [31:0] sch_retire_cycles;
  input wire ctl_abort_valid;
  input wire ctl_abort_all;
  input wire [PFD_TAG_W-1:0] ctl_abort_tag;
  input wire [31:0] ctl_rx_timeout;
  input wire [31:0] ctl_proc_timeout;
  output reg sch_parity_err;
  output wire sch_busy_rx;
  output wire sch_busy_proc;
  output wire sch_bind_valid;
  output wire sch_bind_slot;
  output wire [PFD_BLOCK_W-1:0] sch_bind_block;
  output wire [PFD_NA-1:0] sch_bind_mask;
  output wire [7:0] sch_bind_prefix;
  input wire fft_rx_done;
  input wire fft_rx_slot;
  input wire [CODE_W-1:0] fft_rx_code;
  input wire [SHIFT_W-1:0] fft_rx_shift;
  input wire [AGE_W-1:0] fft_rx_age;
  input wire fft_rx_captured;
  input wire [1:0] fft_rx_beat;
  output wire sch_rx_stop;
  output wire sch_rx_stop_slot;
  output wire sch_fwd_start;
  output wire sch_fwd_src;
  output wire sch_fwd_slot;
  output wire [1:0] sch_fwd_ant;
  output wire [SHIFT_W-1:0] sch_fwd_shift;
  input wire fft_fwd_idle;
  input wire fft_fwd_valid;
  input wire [BEAT_W-1:0] fft_fwd_addr;
  input wire [PFD_PAIR_W-1:0] fft_fwd_data;
  input wire fft_fwd_last;
  output wire sch_slot_release;
  output wire sch_slot_release_slot;
  output wire sch_inv_valid;
  output wire [PFD_YPAIR_W-1:0] sch_inv_data;
  output wire sch_inv_last;
  output wire [PFD_SHIFT_W-1:0] sch_inv_sh;
  input wire fft_inv_valid;
  input wire [BEAT_W-1:0] fft_inv_addr;
  input wire [PFD_PAIR_W-1:0] fft_inv_data;
  input wire fft_inv_last;
  input wire fft_perr;
  output wire sch_pass_valid;
  output wire [PFD_LOG2N-1:0] sch_pass_pos;
  output wire sch_pass_first;
  output wire sch_pass_last;
  output wire [PFD_H_BUS_W-1:0] sch_pass_h;
  output wire [PFD_NU-1:0] sch_pass_users;
  output wire [PFD_NA-1:0] sch_pass_ants;
  output wire [PFD_N0_W-1:0] sch_pass_n0;
  output wire [PFD_VAR_BUS_W-1:0] sch_pass_var;
  output wire [PFD_R_BUS_W-1:0] sch_pass_r;
  output wire [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  output wire [PFD_NU-1:0] sch_pass_fb;
  output wire [PFD_EH_W-1:0] sch_pass_eh;
  output wire [SHIFT_W-1:0] sch_pass_s;
  output wire [PFD_NU*SHIFT_W-1:0] sch_pass_sv;
  input wire slv_out_valid;
  input wire [2:0] slv_out_clamps;
  input wire slv_q0_valid;
  input wire [PFD_Q0_BUS_W-1:0] slv_q0;
  input wire ic_y_valid;
  input wire [PFD_LOG2N-1:0] ic_y_pos;
  input wire [PFD_Y_BUS_W-1:0] ic_y_data;
  input wire ic_sh_valid;
  input wire [PFD_SH_BUS_W-1:0] ic_sh;
  input wire ic_perr;
  output wire sch_tz_valid;
  output wire [BEAT_W-1:0] sch_tz_addr;
  output wire [USER_W-1:0] sch_tz_user;
  output wire [PFD_PAIR_W-1:0] sch_tz_z;
  output wire [PFD_PAIR_W-1:0] sch_tz_vbar;
  output wire [PFD_GAIN_W-1:0] sch_tz_q0;
  output wire [PFD_SHIFT_W-1:0] sch_tz_sh;
  output wire sch_tz_last;
  output wire sch_ctx_valid;
  output wire [USER_W-1:0] sch_ctx_user;
  output wire sch_ctx_mode;
  output wire [PFD_GAIN_W-1:0] sch_ctx_q0;
  output wire [PFD_VAR_W-1:0] sch_ctx_var;
  output wire [PFD_SHIFT_W-1:0] sch_ctx_sh;
  input wire [LANES-1:0] map_var_valid;
  input wire [LANES*USER_W-1:0] map_var_user;
  input wire [LANES*PFD_VAR_W-1:0] map_var;
  input wire [LANES*PFD_SV_W-1:0] map_sv_peak;
  output wire sch_assign_valid;
  output wire [USER_W-1:0] sch_assign_user;
  output wire sch_assign_lane;
  output wire [3:0] sch_assign_bank;
  output wire sch_assign_mode;
  input wire ilv_assign_ready;
  output wire sch_gather_start;
  output wire [USER_W-1:0] sch_gather_user;
  input wire ilv_gather_valid;
  input wire [BEAT_W-1:0] ilv_gather_addr;
  input wire [PFD_PAIR_W-1:0] ilv_gather_data;
  input wire ilv_gather_last;
  input wire ilv_perr;
  input wire [LANES-1:0] dec_done_valid;
  input wire [LANES*USER_W-1:0] dec_done_user;
  input wire [LANES-1:0] dec_done_crc;
  output wire [LANES-1:0] sch_rel_valid;
  output wire [LANES-1:0] sch_rel_send;
  output wire [LANES*PFD_BITS_W-1:0] sch_rel_header;
  input wire dec_bits_idle;
  input wire dec_bits_valid;
  input wire m_axis_bits_tready;
  output wire sch_dec_drop;
  output wire sch_flush;
  input wire dec_perr;

  // local reset release, one copy per submodule instance
  localparam integer RST_ESTFRM = 0;
  localparam integer RST_JOBS = 1;
  localparam integer RST_SEQ = 2;
  localparam integer RST_BUF = 3;
  localparam integer RST_UNIT = 4;
  localparam integer RST_FANOUT = 5;

  wire [RST_FANOUT-1:0] rst_local_n;
  wire rst_unit_n = rst_local_n[RST_UNIT];

  pfd_rst_local #(
      .FANOUT(RST_FANOUT)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(rst_local_n)
  );

  // estimates framer and slots
  wire est_job_valid;
  wire [PFD_BLOCK_W-1:0] est_job_block;
  wire [1:0] est_slot_free;
  wire est_take;
  wire est_take_slot;
  wire est_done;
  wire [CODE_W-1:0] est_code;
  wire [AGE_W-1:0] est_age;
  wire est_captured;
  wire est_beat;
  wire est_job_stop;
  wire est_rd_en;
  wire est_rd_slot;
  wire [PFD_LOG2N-1:0] est_rd_addr;
  wire [PFD_H_BUS_W-1:0] est_rd_h;
  wire [2*PFD_N0_W-1:0] slot_n0;
  wire [2*PFD_EH_W-1:0] slot_eh;
  wire est_perr;

  pfd_sch_estfrm u_estfrm (
      .clk              (clk),
      .rst_n            (rst_local_n[RST_ESTFRM]),
      .ctl_enable       (ctl_enable),
      .s_axis_est_tvalid(s_axis_est_tvalid),
      .s_axis_est_tready(s_axis_est_tready),
      .s_axis_est_tdata (s_axis_est_tdata),
      .s_axis_est_tuser (s_axis_est_tuser),
      .s_axis_est_tlast (s_axis_est_tlast),
      .job_valid        (est_job_valid),
      .job_block        (est_job_block),
      .job_stop         (est_job_stop),
      .job_waiting      (sch_job_waiting),
      .slot_free        (est_slot_free),
      .est_take         (est_take),
      .est_take_slot    (est_take_slot),
      .est_done         (est_done),
      .est_code         (est_code),
      .est_age          (est_age),
      .est_captured     (est_captured),
      .est_beat         (est_beat),
      .rd_en            (est_rd_en),
      .rd_slot          (est_rd_slot),
      .rd_addr          (est_rd_addr),
      .rd_h             (est_rd_h),
      .slot_n0          (slot_n0),
      .slot_eh          (slot_eh),
      .perr             (est_perr)
  );

  // job intake, binding and retirement
  wire head_valid;
  wire head_ready;
  wire [CODE_W-1:0] head_code;
  wire [PFD_DESC_W-1:0] head_desc;
  wire head_sslot;
  wire head_eslot;
  wire [SHIFT_W-1:0] head_shift;
  wire head_abort;
  wire head_slot_release;
  wire head_finish;
  wire [CODE_W-1:0] finish_code;
  wire [PFD_NU-1:0] finish_crc;
  wire [4*PFD_NU-1:0] finish_iters;
  wire [15:0] finish_pivots;
  wire head_retired;

  pfd_sch_jobs u_jobs (
      .clk                  (clk),
      .rst_n                (rst_local_n[RST_JOBS]),
      .ctl_job_valid        (ctl_job_valid),
      .ctl_job_desc         (ctl_job_desc),
      .ctl_abort_valid      (ctl_abort_valid),
      .ctl_abort_all        (ctl_abort_all),
      .ctl_abort_tag        (ctl_abort_tag),
      .ctl_rx_timeout       (ctl_rx_timeout),
      .sch_job_take         (sch_job_take),
      .sch_job_waiting      (sch_job_waiting),
      .sch_bind_valid       (sch_bind_valid),
      .sch_bind_slot        (sch_bind_slot),
      .sch_bind_block       (sch_bind_block),
      .sch_bind_mask        (sch_bind_mask),
      .sch_bind_prefix      (sch_bind_prefix),
      .est_job_valid        (est_job_valid),
      .est_job_block        (est_job_block),
      .est_slot_free        (est_slot_free),
      .est_take             (est_take),
      .est_take_slot        (est_take_slot),
      .est_done             (est_done),
      .est_code             (est_code),
      .est_age              (est_age),
      .est_captured         (est_captured),
      .est_beat             (est_beat),
      .est_job_stop         (est_job_stop),
      .fft_rx_done          (fft_rx_done),
      .fft_rx_slot          (fft_rx_slot),
      .fft_rx_code          (fft_rx_code),
      .fft_rx_shift         (fft_rx_shift),
      .fft_rx_age           (fft_rx_age),
      .fft_rx_captured      (fft_rx_captured),
      .fft_rx_beat          (fft_rx_beat),
      .sch_rx_stop          (sch_rx_stop),
      .sch_rx_stop_slot     (sch_rx_stop_slot),
      .head_valid           (head_valid),
      .head_ready           (head_ready),
      .head_code            (head_code),
      .head_desc            (head_desc),
      .head_sslot           (head_sslot),
      .head_eslot           (head_eslot),
      .head_shift           (head_shift),
      .head_abort           (head_abort),
      .head_slot_release    (head_slot_release),
      .head_finish          (head_finish),
      .finish_code          (finish_code),
      .finish_crc           (finish_crc),
      .finish_iters         (finish_iters),
      .finish_pivots        (finish_pivots),
      .head_retired         (head_retired),
      .sch_retire_valid     (sch_retire_valid),
      .sch_retire_code      (sch_retire_code),
      .sch_retire_crc       (sch_retire_crc),
      .sch_retire_iters     (sch_retire_iters),
      .sch_retire_pivots    (sch_retire_pivots),
      .sch_retire_cycles    (sch_retire_cycles),
      .sch_slot_release     (sch_slot_release),
      .sch_slot_release_slot(sch_slot_release_slot),
      .busy_rx              (sch_busy_rx)
  );

  // sequencing of the passes
  wire [STREAM_W-1:0] fwd_push_stream;
  wire [PFD_NA-1:0] r_complete;
  wire pass_start;
  wire [PFD_NU-1:0] pass_users;
  wire [PFD_NA-1:0] pass_ants;
  wire [PFD_NU-1:0] pass_fb;
  wire pass_busy;
  wire [USER_W-1:0] inv_stream_user;
  wire inv_hold;
  wire inv_hold_release;
  wire inv_read_start;
  wire [USER_W-1:0] inv_read_user;
  wire inv_read_busy;
  wire inv_last_ok;
  wire [PFD_SH_BUS_W-1:0] sh_bus;
  wire [PFD_Q0_BUS_W-1:0] q0_bus;
  wire [PFD_NU-1:0] fb;
  wire [USER_W-1:0] gather_user;
  wire buf_perr;
  wire proc_clear;

  // inputs of the processing path, masked from a watchdog expiry until the job retires
  wire proc_open = !proc_clear;
  wire fwd_valid = fft_fwd_valid && proc_open;
  wire inv_valid = fft_inv_valid && proc_open;
  wire out_valid = slv_out_valid && proc_open;
  wire q0_valid = slv_q0_valid && proc_open;
  wire y_valid = ic_y_valid && proc_open;
  wire sh_valid = ic_sh_valid && proc_open;
  wire [LANES-1:0] var_valid = map_var_valid & {LANES{proc_open}};
  wire assign_ready = ilv_assign_ready && proc_open;
  wire gather_valid = ilv_gather_valid && proc_open;
  wire [LANES-1:0] done_valid = dec_done_valid & {LANES{proc_open}};
  wire parity_event = (est_perr || buf_perr || fft_perr || ic_perr || ilv_perr || dec_perr) && proc_open;
  // a word taken on m_axis_bits, from the port's own ready, so that no port path runs through pfd_dec
  wire bits_beat = dec_bits_valid && m_axis_bits_tready;
  wire progress = sch_pass_valid || fwd_valid || inv_valid || gather_valid || (|done_valid) ||
      bits_beat;

  pfd_sch_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_local_n[RST_SEQ]),
      .head_valid       (head_valid),
      .head_ready       (head_ready),
      .head_code        (head_code),
      .head_desc        (head_desc),
      .head_sslot       (head_sslot),
      .head_eslot       (head_eslot),
      .head_shift       (head_shift),
      .head_abort       (head_abort),
      .head_retired     (head_retired),
      .head_slot_release(head_slot_release),
      .head_finish      (head_finish),
      .finish_code      (finish_code),
      .finish_crc       (finish_crc),
      .finish_iters     (finish_iters),
      .finish_pivots    (finish_pivots),
      .slot_n0          (slot_n0),
      .slot_eh          (slot_eh),
      .fft_fwd_idle     (fft_fwd_idle),
      .sch_fwd_start    (sch_fwd_start),
      .sch_fwd_src      (sch_fwd_src),
      .sch_fwd_slot     (sch_fwd_slot),
      .sch_fwd_ant      (sch_fwd_ant),
      .sch_fwd_shift    (sch_fwd_shift),
      .fwd_push_stream  (fwd_push_stream),
      .r_complete       (r_complete),
      .pass_start       (pass_start),
      .pass_users       (pass_users),
      .pass_ants        (pass_ants),
      .pass_fb          (pass_fb),
      .pass_busy        (pass_busy),
      .sch_pass_users   (sch_pass_users),
      .sch_pass_ants    (sch_pass_ants),
      .sch_pass_n0      (sch_pass_n0),
      .sch_pass_var     (sch_pass_var),
      .sch_pass_fb      (sch_pass_fb),
      .sch_pass_eh      (sch_pass_eh),
      .sch_pass_s       (sch_pass_s),
      .sch_pass_sv      (sch_pass_sv),
      .slv_out_valid    (out_valid),
      .slv_out_clamps   (slv_out_clamps),
      .slv_q0_valid     (q0_valid),
      .slv_q0           (slv_q0),
      .ic_sh_valid      (sh_valid),
      .ic_sh            (ic_sh),
      .inv_stream_user  (inv_stream_user),
      .inv_hold         (inv_hold),
      .inv_hold_release (inv_hold_release),
      .inv_read_start   (inv_read_start),
      .inv_read_user    (inv_read_user),
      .inv_read_busy    (inv_read_busy),
      .inv_last_ok      (inv_last_ok),
      .sh_bus           (sh_bus),
      .q0_bus           (q0_bus),
      .fb               (fb),
      .sch_ctx_valid    (sch_ctx_valid),
      .sch_ctx_user     (sch_ctx_user),
      .sch_ctx_mode     (sch_ctx_mode),
      .sch_ctx_q0       (sch_ctx_q0),
      .sch_ctx_var      (sch_ctx_var),
      .sch_ctx_sh       (sch_ctx_sh),
      .sch_assign_valid (sch_assign_valid),
      .sch_assign_user  (sch_assign_user),
      .sch_assign_lane  (sch_assign_lane),
      .sch_assign_bank  (sch_assign_bank),
      .sch_assign_mode  (sch_assign_mode),
      .ilv_assign_ready (assign_ready),
      .map_var_valid    (var_valid),
      .map_var_user     (map_var_user),
      .map_var          (map_var),
      .map_sv_peak      (map_sv_peak),
      .sch_gather_start (sch_gather_start),
      .sch_gather_user  (sch_gather_user),
      .gather_user      (gather_user),
      .ilv_gather_valid (gather_valid),
      .ilv_gather_last  (ilv_gather_last),
      .dec_done_valid   (done_valid),
      .dec_done_user    (dec_done_user),
      .dec_done_crc     (dec_done_crc),
      .sch_rel_valid    (sch_rel_valid),
      .sch_rel_send     (sch_rel_send),
      .sch_rel_header   (sch_rel_header),
      .dec_bits_idle    (dec_bits_idle),
      .parity_event     (parity_event),
      .ctl_proc_timeout (ctl_proc_timeout),
      .progress         (progress),
      .sch_dec_drop     (sch_dec_drop),
      .sch_flush        (sch_flush),
      .proc_clear       (proc_clear),
      .busy_proc        (sch_busy_proc)
  );

  // block buffers
  pfd_sch_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_local_n[RST_BUF]),
      .clear           (proc_clear),
      .fwd_push        (sch_fwd_start),
      .fwd_push_stream (fwd_push_stream),
      .fft_fwd_valid   (fwd_valid),
      .fft_fwd_addr    (fft_fwd_addr),
      .fft_fwd_data    (fft_fwd_data),
      .fft_fwd_last    (fft_fwd_last),
      .r_complete      (r_complete),
      .pass_start      (pass_start),
      .pass_users      (pass_users),
      .pass_ants       (pass_ants),
      .pass_fb         (pass_fb),
      .pass_eslot      (head_eslot),
      .pass_busy       (pass_busy),
      .est_rd_en       (est_rd_en),
      .est_rd_slot     (est_rd_slot),
      .est_rd_addr     (est_rd_addr),
      .est_rd_h        (est_rd_h),
      .sch_pass_valid  (sch_pass_valid),
      .sch_pass_pos    (sch_pass_pos),
      .sch_pass_first  (sch_pass_first),
      .sch_pass_last   (sch_pass_last),
      .sch_pass_h      (sch_pass_h),
      .sch_pass_r      (sch_pass_r),
      .sch_pass_vbar   (sch_pass_vbar),
      .ic_y_valid      (y_valid),
      .ic_y_pos        (ic_y_pos),
      .ic_y_data       (ic_y_data),
      .inv_stream_user (inv_stream_user),
      .inv_hold        (inv_hold),
      .inv_hold_release(inv_hold_release),
      .inv_read_start  (inv_read_start),
      .inv_read_user   (inv_read_user),
      .inv_read_busy   (inv_read_busy),
      .inv_last_ok     (inv_last_ok),
      .sh_bus          (sh_bus),
      .q0_bus          (q0_bus),
      .fb              (fb),
      .sch_inv_valid   (sch_inv_valid),
      .sch_inv_data    (sch_inv_data),
      .sch_inv_last    (sch_inv_last),
      .sch_inv_sh      (sch_inv_sh),
      .fft_inv_valid   (inv_valid),
      .fft_inv_addr    (fft_inv_addr),
      .fft_inv_data    (fft_inv_data),
      .fft_inv_last    (fft_inv_last),
      .sch_tz_valid    (sch_tz_valid),
      .sch_tz_addr     (sch_tz_addr),
      .sch_tz_user     (sch_tz_user),
      .sch_tz_z        (sch_tz_z),
      .sch_tz_vbar     (sch_tz_vbar),
      .sch_tz_q0       (sch_tz_q0),
      .sch_tz_sh       (sch_tz_sh),
      .sch_tz_last     (sch_tz_last),
      .ilv_gather_valid(gather_valid),
      .ilv_gather_addr (ilv_gather_addr),
      .ilv_gather_data (ilv_gather_data),
      .gather_user     (gather_user),
      .perr            (buf_perr)
  );

  // parity errors of every buffer
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      sch_parity_err <= 1'b0;
    end else begin
      sch_parity_err <= parity_event;
    end
  end

endmodule
