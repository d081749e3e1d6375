module pfd_sch_seq_fv (
    clk,
    rst_n,
    head_valid,
    head_ready,
    head_code,
    head_desc,
    head_sslot,
    head_eslot,
    head_shift,
    head_abort,
    head_retired,
    slot_n0,
    slot_eh,
    fft_fwd_idle,
    r_complete,
    pass_busy,
    slv_out_valid,
    slv_out_clamps,
    slv_q0_valid,
    slv_q0,
    ic_sh_valid,
    ic_sh,
    inv_hold,
    inv_read_busy,
    inv_last_ok,
    ilv_assign_ready,
    map_var_valid,
    map_var_user,
    map_var,
    map_sv_peak,
    ilv_gather_valid,
    ilv_gather_last,
    dec_done_valid,
    dec_done_user,
    dec_done_crc,
    dec_bits_idle,
    parity_event,
    ctl_proc_timeout,
    progress
);

  `include "pfd_defs.vh"

  localparam integer USER_W = 3;
  localparam integer CODE_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer ITER_W = 4;
  localparam integer BANK_W = 4;
  localparam integer PIVOTS_W = 16;
  localparam integer STREAM_W = 4;
  localparam integer LANES = 2;
  localparam integer TIMER_W = 32;
  localparam [2:0] P_IDLE = 3'd0;

  input logic clk;
  input logic rst_n;
  input logic head_valid;
  input logic head_ready;
  input logic [CODE_W-1:0] head_code;
  input logic [PFD_DESC_W-1:0] head_desc;
  input logic head_sslot;
  input logic head_eslot;
  input logic [SHIFT_W-1:0] head_shift;
  input logic head_abort;
  input logic head_retired;
  input logic [2*PFD_N0_W-1:0] slot_n0;
  input logic [2*PFD_EH_W-1:0] slot_eh;
  input logic fft_fwd_idle;
  input logic [PFD_NA-1:0] r_complete;
  input logic pass_busy;
  input logic slv_out_valid;
  input logic [2:0] slv_out_clamps;
  input logic slv_q0_valid;
  input logic [PFD_Q0_BUS_W-1:0] slv_q0;
  input logic ic_sh_valid;
  input logic [PFD_SH_BUS_W-1:0] ic_sh;
  input logic inv_hold;
  input logic inv_read_busy;
  input logic inv_last_ok;
  input logic ilv_assign_ready;
  input logic [LANES-1:0] map_var_valid;
  input logic [LANES*USER_W-1:0] map_var_user;
  input logic [LANES*PFD_VAR_W-1:0] map_var;
  input logic [LANES*PFD_SV_W-1:0] map_sv_peak;
  input logic ilv_gather_valid;
  input logic ilv_gather_last;
  input logic [LANES-1:0] dec_done_valid;
  input logic [LANES*USER_W-1:0] dec_done_user;
  input logic [LANES-1:0] dec_done_crc;
  input logic dec_bits_idle;
  input logic parity_event;
  input logic [TIMER_W-1:0] ctl_proc_timeout;
  input logic progress;

  // the first step is in reset, later resets may come at any step
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  // original and mutated copy on the same inputs
  logic original_head_slot_release;
  logic mutant_head_slot_release;
  logic original_head_finish;
  logic mutant_head_finish;
  logic [CODE_W-1:0] original_finish_code;
  logic [CODE_W-1:0] mutant_finish_code;
  logic [PFD_NU-1:0] original_finish_crc;
  logic [PFD_NU-1:0] mutant_finish_crc;
  logic [PFD_NU*ITER_W-1:0] original_finish_iters;
  logic [PFD_NU*ITER_W-1:0] mutant_finish_iters;
  logic [PIVOTS_W-1:0] original_finish_pivots;
  logic [PIVOTS_W-1:0] mutant_finish_pivots;
  logic original_sch_fwd_start;
  logic mutant_sch_fwd_start;
  logic original_sch_fwd_src;
  logic mutant_sch_fwd_src;
  logic original_sch_fwd_slot;
  logic mutant_sch_fwd_slot;
  logic [1:0] original_sch_fwd_ant;
  logic [1:0] mutant_sch_fwd_ant;
  logic [SHIFT_W-1:0] original_sch_fwd_shift;
  logic [SHIFT_W-1:0] mutant_sch_fwd_shift;
  logic [STREAM_W-1:0] original_fwd_push_stream;
  logic [STREAM_W-1:0] mutant_fwd_push_stream;
  logic original_pass_start;
  logic mutant_pass_start;
  logic [PFD_NU-1:0] original_pass_users;
  logic [PFD_NU-1:0] mutant_pass_users;
  logic [PFD_NA-1:0] original_pass_ants;
  logic [PFD_NA-1:0] mutant_pass_ants;
  logic [PFD_NU-1:0] original_pass_fb;
  logic [PFD_NU-1:0] mutant_pass_fb;
  logic [PFD_NU-1:0] original_sch_pass_users;
  logic [PFD_NU-1:0] mutant_sch_pass_users;
  logic [PFD_NA-1:0] original_sch_pass_ants;
  logic [PFD_NA-1:0] mutant_sch_pass_ants;
  logic [PFD_N0_W-1:0] original_sch_pass_n0;
  logic [PFD_N0_W-1:0] mutant_sch_pass_n0;
  logic [PFD_VAR_BUS_W-1:0] original_sch_pass_var;
  logic [PFD_VAR_BUS_W-1:0] mutant_sch_pass_var;
  logic [PFD_NU-1:0] original_sch_pass_fb;
  logic [PFD_NU-1:0] mutant_sch_pass_fb;
  logic [PFD_EH_W-1:0] original_sch_pass_eh;
  logic [PFD_EH_W-1:0] mutant_sch_pass_eh;
  logic [SHIFT_W-1:0] original_sch_pass_s;
  logic [SHIFT_W-1:0] mutant_sch_pass_s;
  logic [PFD_NU*SHIFT_W-1:0] original_sch_pass_sv;
  logic [PFD_NU*SHIFT_W-1:0] mutant_sch_pass_sv;
  logic [USER_W-1:0] original_inv_stream_user;
  logic [USER_W-1:0] mutant_inv_stream_user;
  logic original_inv_hold_release;
  logic mutant_inv_hold_release;
  logic original_inv_read_start;
  logic mutant_inv_read_start;
  logic [USER_W-1:0] original_inv_read_user;
  logic [USER_W-1:0] mutant_inv_read_user;
  logic [PFD_SH_BUS_W-1:0] original_sh_bus;
  logic [PFD_SH_BUS_W-1:0] mutant_sh_bus;
  logic [PFD_Q0_BUS_W-1:0] original_q0_bus;
  logic [PFD_Q0_BUS_W-1:0] mutant_q0_bus;
  logic [PFD_NU-1:0] original_fb;
  logic [PFD_NU-1:0] mutant_fb;
  logic original_sch_ctx_valid;
  logic mutant_sch_ctx_valid;
  logic [USER_W-1:0] original_sch_ctx_user;
  logic [USER_W-1:0] mutant_sch_ctx_user;
  logic original_sch_ctx_mode;
  logic mutant_sch_ctx_mode;
  logic [PFD_GAIN_W-1:0] original_sch_ctx_q0;
  logic [PFD_GAIN_W-1:0] mutant_sch_ctx_q0;
  logic [PFD_VAR_W-1:0] original_sch_ctx_var;
  logic [PFD_VAR_W-1:0] mutant_sch_ctx_var;
  logic [PFD_SHIFT_W-1:0] original_sch_ctx_sh;
  logic [PFD_SHIFT_W-1:0] mutant_sch_ctx_sh;
  logic original_sch_assign_valid;
  logic mutant_sch_assign_valid;
  logic [USER_W-1:0] original_sch_assign_user;
  logic [USER_W-1:0] mutant_sch_assign_user;
  logic original_sch_assign_lane;
  logic mutant_sch_assign_lane;
  logic [BANK_W-1:0] original_sch_assign_bank;
  logic [BANK_W-1:0] mutant_sch_assign_bank;
  logic original_sch_assign_mode;
  logic mutant_sch_assign_mode;
  logic original_sch_gather_start;
  logic mutant_sch_gather_start;
  logic [USER_W-1:0] original_sch_gather_user;
  logic [USER_W-1:0] mutant_sch_gather_user;
  logic [USER_W-1:0] original_gather_user;
  logic [USER_W-1:0] mutant_gather_user;
  logic [LANES-1:0] original_sch_rel_valid;
  logic [LANES-1:0] mutant_sch_rel_valid;
  logic [LANES-1:0] original_sch_rel_send;
  logic [LANES-1:0] mutant_sch_rel_send;
  logic [LANES*PFD_BITS_W-1:0] original_sch_rel_header;
  logic [LANES*PFD_BITS_W-1:0] mutant_sch_rel_header;
  logic original_sch_dec_drop;
  logic mutant_sch_dec_drop;
  logic original_sch_flush;
  logic mutant_sch_flush;
  logic original_proc_clear;
  logic mutant_proc_clear;
  logic original_busy_proc;
  logic mutant_busy_proc;

  pfd_sch_seq u_original (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_ready(head_ready),
      .head_code(head_code),
      .head_desc(head_desc),
      .head_sslot(head_sslot),
      .head_eslot(head_eslot),
      .head_shift(head_shift),
      .head_abort(head_abort),
      .head_retired(head_retired),
      .slot_n0(slot_n0),
      .slot_eh(slot_eh),
      .fft_fwd_idle(fft_fwd_idle),
      .r_complete(r_complete),
      .pass_busy(pass_busy),
      .slv_out_valid(slv_out_valid),
      .slv_out_clamps(slv_out_clamps),
      .slv_q0_valid(slv_q0_valid),
      .slv_q0(slv_q0),
      .ic_sh_valid(ic_sh_valid),
      .ic_sh(ic_sh),
      .inv_hold(inv_hold),
      .inv_read_busy(inv_read_busy),
      .inv_last_ok(inv_last_ok),
      .ilv_assign_ready(ilv_assign_ready),
      .map_var_valid(map_var_valid),
      .map_var_user(map_var_user),
      .map_var(map_var),
      .map_sv_peak(map_sv_peak),
      .ilv_gather_valid(ilv_gather_valid),
      .ilv_gather_last(ilv_gather_last),
      .dec_done_valid(dec_done_valid),
      .dec_done_user(dec_done_user),
      .dec_done_crc(dec_done_crc),
      .dec_bits_idle(dec_bits_idle),
      .parity_event(parity_event),
      .ctl_proc_timeout(ctl_proc_timeout),
      .progress(progress),
      .head_slot_release(original_head_slot_release),
      .head_finish(original_head_finish),
      .finish_code(original_finish_code),
      .finish_crc(original_finish_crc),
      .finish_iters(original_finish_iters),
      .finish_pivots(original_finish_pivots),
      .sch_fwd_start(original_sch_fwd_start),
      .sch_fwd_src(original_sch_fwd_src),
      .sch_fwd_slot(original_sch_fwd_slot),
      .sch_fwd_ant(original_sch_fwd_ant),
      .sch_fwd_shift(original_sch_fwd_shift),
      .fwd_push_stream(original_fwd_push_stream),
      .pass_start(original_pass_start),
      .pass_users(original_pass_users),
      .pass_ants(original_pass_ants),
      .pass_fb(original_pass_fb),
      .sch_pass_users(original_sch_pass_users),
      .sch_pass_ants(original_sch_pass_ants),
      .sch_pass_n0(original_sch_pass_n0),
      .sch_pass_var(original_sch_pass_var),
      .sch_pass_fb(original_sch_pass_fb),
      .sch_pass_eh(original_sch_pass_eh),
      .sch_pass_s(original_sch_pass_s),
      .sch_pass_sv(original_sch_pass_sv),
      .inv_stream_user(original_inv_stream_user),
      .inv_hold_release(original_inv_hold_release),
      .inv_read_start(original_inv_read_start),
      .inv_read_user(original_inv_read_user),
      .sh_bus(original_sh_bus),
      .q0_bus(original_q0_bus),
      .fb(original_fb),
      .sch_ctx_valid(original_sch_ctx_valid),
      .sch_ctx_user(original_sch_ctx_user),
      .sch_ctx_mode(original_sch_ctx_mode),
      .sch_ctx_q0(original_sch_ctx_q0),
      .sch_ctx_var(original_sch_ctx_var),
      .sch_ctx_sh(original_sch_ctx_sh),
      .sch_assign_valid(original_sch_assign_valid),
      .sch_assign_user(original_sch_assign_user),
      .sch_assign_lane(original_sch_assign_lane),
      .sch_assign_bank(original_sch_assign_bank),
      .sch_assign_mode(original_sch_assign_mode),
      .sch_gather_start(original_sch_gather_start),
      .sch_gather_user(original_sch_gather_user),
      .gather_user(original_gather_user),
      .sch_rel_valid(original_sch_rel_valid),
      .sch_rel_send(original_sch_rel_send),
      .sch_rel_header(original_sch_rel_header),
      .sch_dec_drop(original_sch_dec_drop),
      .sch_flush(original_sch_flush),
      .proc_clear(original_proc_clear),
      .busy_proc(original_busy_proc)
  );

  pfd_sch_seq_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_ready(head_ready),
      .head_code(head_code),
      .head_desc(head_desc),
      .head_sslot(head_sslot),
      .head_eslot(head_eslot),
      .head_shift(head_shift),
      .head_abort(head_abort),
      .head_retired(head_retired),
      .slot_n0(slot_n0),
      .slot_eh(slot_eh),
      .fft_fwd_idle(fft_fwd_idle),
      .r_complete(r_complete),
      .pass_busy(pass_busy),
      .slv_out_valid(slv_out_valid),
      .slv_out_clamps(slv_out_clamps),
      .slv_q0_valid(slv_q0_valid),
      .slv_q0(slv_q0),
      .ic_sh_valid(ic_sh_valid),
      .ic_sh(ic_sh),
      .inv_hold(inv_hold),
      .inv_read_busy(inv_read_busy),
      .inv_last_ok(inv_last_ok),
      .ilv_assign_ready(ilv_assign_ready),
      .map_var_valid(map_var_valid),
      .map_var_user(map_var_user),
      .map_var(map_var),
      .map_sv_peak(map_sv_peak),
      .ilv_gather_valid(ilv_gather_valid),
      .ilv_gather_last(ilv_gather_last),
      .dec_done_valid(dec_done_valid),
      .dec_done_user(dec_done_user),
      .dec_done_crc(dec_done_crc),
      .dec_bits_idle(dec_bits_idle),
      .parity_event(parity_event),
      .ctl_proc_timeout(ctl_proc_timeout),
      .progress(progress),
      .head_slot_release(mutant_head_slot_release),
      .head_finish(mutant_head_finish),
      .finish_code(mutant_finish_code),
      .finish_crc(mutant_finish_crc),
      .finish_iters(mutant_finish_iters),
      .finish_pivots(mutant_finish_pivots),
      .sch_fwd_start(mutant_sch_fwd_start),
      .sch_fwd_src(mutant_sch_fwd_src),
      .sch_fwd_slot(mutant_sch_fwd_slot),
      .sch_fwd_ant(mutant_sch_fwd_ant),
      .sch_fwd_shift(mutant_sch_fwd_shift),
      .fwd_push_stream(mutant_fwd_push_stream),
      .pass_start(mutant_pass_start),
      .pass_users(mutant_pass_users),
      .pass_ants(mutant_pass_ants),
      .pass_fb(mutant_pass_fb),
      .sch_pass_users(mutant_sch_pass_users),
      .sch_pass_ants(mutant_sch_pass_ants),
      .sch_pass_n0(mutant_sch_pass_n0),
      .sch_pass_var(mutant_sch_pass_var),
      .sch_pass_fb(mutant_sch_pass_fb),
      .sch_pass_eh(mutant_sch_pass_eh),
      .sch_pass_s(mutant_sch_pass_s),
      .sch_pass_sv(mutant_sch_pass_sv),
      .inv_stream_user(mutant_inv_stream_user),
      .inv_hold_release(mutant_inv_hold_release),
      .inv_read_start(mutant_inv_read_start),
      .inv_read_user(mutant_inv_read_user),
      .sh_bus(mutant_sh_bus),
      .q0_bus(mutant_q0_bus),
      .fb(mutant_fb),
      .sch_ctx_valid(mutant_sch_ctx_valid),
      .sch_ctx_user(mutant_sch_ctx_user),
      .sch_ctx_mode(mutant_sch_ctx_mode),
      .sch_ctx_q0(mutant_sch_ctx_q0),
      .sch_ctx_var(mutant_sch_ctx_var),
      .sch_ctx_sh(mutant_sch_ctx_sh),
      .sch_assign_valid(mutant_sch_assign_valid),
      .sch_assign_user(mutant_sch_assign_user),
      .sch_assign_lane(mutant_sch_assign_lane),
      .sch_assign_bank(mutant_sch_assign_bank),
      .sch_assign_mode(mutant_sch_assign_mode),
      .sch_gather_start(mutant_sch_gather_start),
      .sch_gather_user(mutant_sch_gather_user),
      .gather_user(mutant_gather_user),
      .sch_rel_valid(mutant_sch_rel_valid),
      .sch_rel_send(mutant_sch_rel_send),
      .sch_rel_header(mutant_sch_rel_header),
      .sch_dec_drop(mutant_sch_dec_drop),
      .sch_flush(mutant_sch_flush),
      .proc_clear(mutant_proc_clear),
      .busy_proc(mutant_busy_proc)
  );

  // gains taken since reset, which a pass start would drop
  logic gains_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gains_seen_q <= 1'b0;
    end else if (slv_q0_valid && !original_pass_start) begin
      gains_seen_q <= 1'b1;
    end
  end

  // what the rest of the block guarantees at these ports
  always @* begin
    if (first_step) begin
      assume (!rst_n);
    end
    if (rst_n && dec_done_valid != '0) begin
      assume (original_busy_proc);
      assume (gains_seen_q);
    end
  end

  // strengthening: the copies hold the same state but for the users running before the first job
  // and the gains before the first gains
  logic job_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_seen_q <= 1'b0;
    end else if (u_original.job_begin) begin
      job_seen_q <= 1'b1;
    end
  end

  always @* begin
    if (!first_step) begin
      assert (u_original.sch_pass_users == u_mutant.sch_pass_users);
      assert (u_original.sch_pass_ants == u_mutant.sch_pass_ants);
      assert (u_original.sch_pass_n0 == u_mutant.sch_pass_n0);
      assert (u_original.sch_pass_var == u_mutant.sch_pass_var);
      assert (u_original.sch_pass_fb == u_mutant.sch_pass_fb);
      assert (u_original.sch_pass_eh == u_mutant.sch_pass_eh);
      assert (u_original.sch_pass_s == u_mutant.sch_pass_s);
      assert (u_original.sch_pass_sv == u_mutant.sch_pass_sv);
      assert (u_original.sch_dec_drop == u_mutant.sch_dec_drop);
      assert (u_original.proc_q == u_mutant.proc_q);
      assert (u_original.iteration_q == u_mutant.iteration_q);
      assert (u_original.front_left_q == u_mutant.front_left_q);
      assert (u_original.slot_released_q == u_mutant.slot_released_q);
      assert (u_original.fail_q == u_mutant.fail_q);
      assert (u_original.fail_code_q == u_mutant.fail_code_q);
      assert (u_original.dropped_q == u_mutant.dropped_q);
      assert (u_original.u_watchdog.count_q == u_mutant.u_watchdog.count_q);
      assert (u_original.u_watchdog.limit_q == u_mutant.u_watchdog.limit_q);
      assert (u_original.drain_q == u_mutant.drain_q);
      assert (u_original.clear_q == u_mutant.clear_q);
      assert (u_original.sch_flush == u_mutant.sch_flush);
      assert (u_original.flush_count_q == u_mutant.flush_count_q);
      assert (u_original.u_iter.sch_rel_valid == u_mutant.u_iter.sch_rel_valid);
      assert (u_original.u_iter.sch_rel_send == u_mutant.u_iter.sch_rel_send);
      assert (u_original.u_iter.sch_rel_header == u_mutant.u_iter.sch_rel_header);
      assert (u_original.u_iter.var_q == u_mutant.u_iter.var_q);
      assert (u_original.u_iter.var_new_q == u_mutant.u_iter.var_new_q);
      assert (u_original.u_iter.sv_q == u_mutant.u_iter.sv_q);
      assert (u_original.u_iter.sv_new_q == u_mutant.u_iter.sv_new_q);
      assert (u_original.u_iter.sh_q == u_mutant.u_iter.sh_q);
      assert (u_original.u_iter.iters_q == u_mutant.u_iter.iters_q);
      assert (u_original.u_iter.fb_q == u_mutant.u_iter.fb_q);
      assert (u_original.u_iter.released_q == u_mutant.u_iter.released_q);
      assert (u_original.u_iter.crc_ok_q == u_mutant.u_iter.crc_ok_q);
      assert (u_original.u_iter.decided_q == u_mutant.u_iter.decided_q);
      assert (u_original.u_iter.continue_q == u_mutant.u_iter.continue_q);
      assert (u_original.u_iter.var_ready_q == u_mutant.u_iter.var_ready_q);
      assert (u_original.u_iter.issued_q == u_mutant.u_iter.issued_q);
      assert (u_original.u_iter.gathered_q == u_mutant.u_iter.gathered_q);
      assert (u_original.u_iter.q0_seen_q == u_mutant.u_iter.q0_seen_q);
      assert (u_original.u_iter.sh_seen_q == u_mutant.u_iter.sh_seen_q);
      assert (u_original.u_iter.pivots_q == u_mutant.u_iter.pivots_q);
      assert (u_original.u_iter.queue_user_q[0] == u_mutant.u_iter.queue_user_q[0]);
      assert (u_original.u_iter.queue_user_q[1] == u_mutant.u_iter.queue_user_q[1]);
      assert (u_original.u_iter.queue_count_q == u_mutant.u_iter.queue_count_q);
      assert (u_original.u_iter.queue_fwd_q == u_mutant.u_iter.queue_fwd_q);
      assert (u_original.u_feed.sch_ctx_valid == u_mutant.u_feed.sch_ctx_valid);
      assert (u_original.u_feed.sch_ctx_user == u_mutant.u_feed.sch_ctx_user);
      assert (u_original.u_feed.sch_ctx_mode == u_mutant.u_feed.sch_ctx_mode);
      assert (u_original.u_feed.sch_ctx_q0 == u_mutant.u_feed.sch_ctx_q0);
      assert (u_original.u_feed.sch_ctx_var == u_mutant.u_feed.sch_ctx_var);
      assert (u_original.u_feed.sch_ctx_sh == u_mutant.u_feed.sch_ctx_sh);
      assert (u_original.u_feed.sch_assign_user == u_mutant.u_feed.sch_assign_user);
      assert (u_original.u_feed.sch_assign_lane == u_mutant.u_feed.sch_assign_lane);
      assert (u_original.u_feed.sch_assign_bank == u_mutant.u_feed.sch_assign_bank);
      assert (u_original.u_feed.sch_assign_mode == u_mutant.u_feed.sch_assign_mode);
      assert (u_original.u_feed.feed_q == u_mutant.u_feed.feed_q);
      assert (u_original.u_feed.ctx_state_q == u_mutant.u_feed.ctx_state_q);
      assert (u_original.u_feed.ctx_left_q == u_mutant.u_feed.ctx_left_q);
      assert (u_original.u_feed.ctx_age_q == u_mutant.u_feed.ctx_age_q);
      assert (u_original.u_feed.ctx_started_q == u_mutant.u_feed.ctx_started_q);
      assert (u_original.u_feed.feed_left_q == u_mutant.u_feed.feed_left_q);
      assert (u_original.u_feed.stream_user_q == u_mutant.u_feed.stream_user_q);
      if (job_seen_q) begin
        assert (u_original.u_iter.running_q == u_mutant.u_iter.running_q);
      end else begin
        assert (u_original.proc_q == P_IDLE && u_original.u_iter.decided_q == '0);
      end
      if (gains_seen_q) begin
        assert (u_original.u_iter.q0_q == u_mutant.u_iter.q0_q);
      end else begin
        assert (!u_original.u_iter.q0_seen_q && u_original.u_feed.ctx_state_q != 2'd2);
      end
    end
  end

  // a decision of a job in its iterations
  always @* begin
    if (!first_step) begin
      cover (rst_n && dec_done_valid != '0 && u_original.proc_q == 3'd2);
    end
  end

  // equal outputs, the gains only once they have come
  always @* begin
    assert (original_head_slot_release == mutant_head_slot_release);
    assert (original_head_finish == mutant_head_finish);
    assert (original_finish_code == mutant_finish_code);
    assert (original_finish_crc == mutant_finish_crc);
    assert (original_finish_iters == mutant_finish_iters);
    assert (original_finish_pivots == mutant_finish_pivots);
    assert (original_sch_fwd_start == mutant_sch_fwd_start);
    assert (original_sch_fwd_src == mutant_sch_fwd_src);
    assert (original_sch_fwd_slot == mutant_sch_fwd_slot);
    assert (original_sch_fwd_ant == mutant_sch_fwd_ant);
    assert (original_sch_fwd_shift == mutant_sch_fwd_shift);
    assert (original_fwd_push_stream == mutant_fwd_push_stream);
    assert (original_pass_start == mutant_pass_start);
    assert (original_pass_users == mutant_pass_users);
    assert (original_pass_ants == mutant_pass_ants);
    assert (original_pass_fb == mutant_pass_fb);
    assert (original_sch_pass_users == mutant_sch_pass_users);
    assert (original_sch_pass_ants == mutant_sch_pass_ants);
    assert (original_sch_pass_n0 == mutant_sch_pass_n0);
    assert (original_sch_pass_var == mutant_sch_pass_var);
    assert (original_sch_pass_fb == mutant_sch_pass_fb);
    assert (original_sch_pass_eh == mutant_sch_pass_eh);
    assert (original_sch_pass_s == mutant_sch_pass_s);
    assert (original_sch_pass_sv == mutant_sch_pass_sv);
    assert (original_inv_stream_user == mutant_inv_stream_user);
    assert (original_inv_hold_release == mutant_inv_hold_release);
    assert (original_inv_read_start == mutant_inv_read_start);
    assert (original_inv_read_user == mutant_inv_read_user);
    assert (original_sh_bus == mutant_sh_bus);
    if (gains_seen_q) begin
      assert (original_q0_bus == mutant_q0_bus);
    end
    assert (original_fb == mutant_fb);
    assert (original_sch_ctx_valid == mutant_sch_ctx_valid);
    assert (original_sch_ctx_user == mutant_sch_ctx_user);
    assert (original_sch_ctx_mode == mutant_sch_ctx_mode);
    assert (original_sch_ctx_q0 == mutant_sch_ctx_q0);
    assert (original_sch_ctx_var == mutant_sch_ctx_var);
    assert (original_sch_ctx_sh == mutant_sch_ctx_sh);
    assert (original_sch_assign_valid == mutant_sch_assign_valid);
    assert (original_sch_assign_user == mutant_sch_assign_user);
    assert (original_sch_assign_lane == mutant_sch_assign_lane);
    assert (original_sch_assign_bank == mutant_sch_assign_bank);
    assert (original_sch_assign_mode == mutant_sch_assign_mode);
    assert (original_sch_gather_start == mutant_sch_gather_start);
    assert (original_sch_gather_user == mutant_sch_gather_user);
    assert (original_gather_user == mutant_gather_user);
    assert (original_sch_rel_valid == mutant_sch_rel_valid);
    assert (original_sch_rel_send == mutant_sch_rel_send);
    assert (original_sch_rel_header == mutant_sch_rel_header);
    assert (original_sch_dec_drop == mutant_sch_dec_drop);
    assert (original_sch_flush == mutant_sch_flush);
    assert (original_proc_clear == mutant_proc_clear);
    assert (original_busy_proc == mutant_busy_proc);
  end

endmodule
