module pfd_sch_bound_fv (
    input logic       clk,
    input logic       rst_n,
    input logic       next_ready,
    input logic [3:0] next_code,
    input logic [1:0] next_users,
    input logic [3:0] next_ants,
    input logic [1:0] next_cap_0,
    input logic [1:0] next_cap_1,
    input logic       head_abort,
    input logic       parity_event,
    input logic [2:0] ctl_proc_timeout,
    input logic       progress,
    input logic       stall,
    input logic       fft_fwd_idle,
    input logic [3:0] r_complete,
    input logic       pass_busy,
    input logic       slv_q0_valid,
    input logic [1:0] q0_nonzero,
    input logic       ic_sh_valid,
    input logic       inv_hold,
    input logic       inv_read_busy,
    input logic       inv_last_ok,
    input logic       ilv_assign_ready,
    input logic [1:0] map_var_valid,
    input logic [5:0] map_var_user,
    input logic       ilv_gather_valid,
    input logic       ilv_gather_last,
    input logic [1:0] dec_done_valid,
    input logic [5:0] dec_done_user,
    input logic [1:0] dec_done_crc,
    input logic       dec_bits_idle,
    input logic [3:0] next_invalid_ahead
);

  `include "pfd_defs.vh"

  // reduced sizes and the latency bounds of the engines
  localparam int Users = 2;
  localparam int Cap = 2;
  localparam int ContextLatency = 2;
  localparam int LFwd = 2;
  localparam int LPass = 4;
  localparam int LInv = 3;
  localparam int LAssign = 2;
  localparam int LDec = 4;
  localparam int LGather = 2;
  localparam int LBits = 2;
  localparam int MaxInvalidAhead = PFD_QUEUE_DEPTH - 4;
  localparam int AgeWidth = 3;
  localparam int AgeMax = (1 << AgeWidth) - 1;

  typedef logic [AgeWidth-1:0] age_t;

  // the first step is in reset, later resets may come at any step
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  always @* begin
    if (first_step) begin
      assume (!rst_n);
    end
  end

  // ports of the unit under proof
  logic                         head_slot_release;
  logic                         head_finish;
  logic [                  3:0] finish_code;
  logic [            Users-1:0] finish_crc;
  logic [          Users*4-1:0] finish_iters;
  logic [                 15:0] finish_pivots;
  logic                         sch_fwd_start;
  logic                         sch_fwd_src;
  logic                         sch_fwd_slot;
  logic [                  1:0] sch_fwd_ant;
  logic [                  3:0] sch_fwd_shift;
  logic [                  3:0] fwd_push_stream;
  logic                         pass_start;
  logic [            Users-1:0] pass_users;
  logic [           PFD_NA-1:0] pass_ants;
  logic [            Users-1:0] pass_fb;
  logic [            Users-1:0] sch_pass_users;
  logic [           PFD_NA-1:0] sch_pass_ants;
  logic [         PFD_N0_W-1:0] sch_pass_n0;
  logic [  Users*PFD_VAR_W-1:0] sch_pass_var;
  logic [            Users-1:0] sch_pass_fb;
  logic [         PFD_EH_W-1:0] sch_pass_eh;
  logic [                  3:0] sch_pass_s;
  logic [          Users*4-1:0] sch_pass_sv;
  logic [                  2:0] inv_stream_user;
  logic                         inv_hold_release;
  logic                         inv_read_start;
  logic [                  2:0] inv_read_user;
  logic [Users*PFD_SHIFT_W-1:0] sh_bus;
  logic [ Users*PFD_GAIN_W-1:0] q0_bus;
  logic [            Users-1:0] fb;
  logic                         sch_ctx_valid;
  logic [                  2:0] sch_ctx_user;
  logic                         sch_ctx_mode;
  logic [       PFD_GAIN_W-1:0] sch_ctx_q0;
  logic [        PFD_VAR_W-1:0] sch_ctx_var;
  logic [      PFD_SHIFT_W-1:0] sch_ctx_sh;
  logic                         sch_assign_valid;
  logic [                  2:0] sch_assign_user;
  logic                         sch_assign_lane;
  logic [                  3:0] sch_assign_bank;
  logic                         sch_assign_mode;
  logic                         sch_gather_start;
  logic [                  2:0] sch_gather_user;
  logic [                  2:0] gather_user;
  logic [                  1:0] sch_rel_valid;
  logic [                  1:0] sch_rel_send;
  logic [     2*PFD_BITS_W-1:0] sch_rel_header;
  logic                         sch_dec_drop;
  logic                         sch_flush;
  logic                         proc_clear;
  logic                         busy_proc;
  logic [ Users*PFD_GAIN_W-1:0] slv_q0;

  // Head job of pfd_sch_jobs, held while it is processed. After its finish, pfd_sch_jobs retires
  // the INVALID jobs ahead of it one a cycle, the job in the cycle after the last of them, and
  // raises head_retired one cycle later.
  localparam logic [2:0] StateIdle = 3'd0;

  logic [     Users-1:0] held_users;
  logic [           3:0] held_ants;
  logic [           1:0] held_cap     [Users];
  logic [     Users-1:0] job_users;
  logic [           3:0] job_ants;
  logic [           1:0] job_cap      [Users];
  logic [PFD_DESC_W-1:0] head_desc;
  logic                  seq_idle;
  logic                  finished_q;
  logic [           3:0] invalid_ahead;
  logic [           3:0] retire_wait;
  logic                  retire_now;
  logic                  head_retired;

  assign seq_idle   = u_seq.proc_q == StateIdle;
  assign job_users  = seq_idle ? next_users : held_users;
  assign job_ants   = seq_idle ? next_ants : held_ants;
  assign job_cap[0] = seq_idle ? next_cap_0 : held_cap[0];
  assign job_cap[1] = seq_idle ? next_cap_1 : held_cap[1];

  always @* begin
    head_desc = '0;
    head_desc[PFD_D_USERS+:Users] = job_users;
    head_desc[PFD_D_ANTS+:PFD_NA] = job_ants;
    for (int user = 0; user < Users; user++) begin
      head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:4] = 4'(job_cap[user]);
    end
  end

  always @* begin
    assume (next_users != '0 && next_ants != '0 && next_ants[3:2] == '0);
    assume (next_cap_0 != '0 && 32'(next_cap_0) <= Cap);
    assume (next_cap_1 != '0 && 32'(next_cap_1) <= Cap);
    assume (32'(next_invalid_ahead) <= MaxInvalidAhead);
  end

  assign retire_now = finished_q && invalid_ahead == '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_users   <= '0;
      held_ants    <= '0;
      held_cap[0]  <= '0;
      held_cap[1]  <= '0;
      finished_q    <= 1'b0;
      invalid_ahead <= '0;
      retire_wait   <= '0;
      head_retired  <= 1'b0;
    end else begin
      if (seq_idle) begin
        held_users  <= next_users;
        held_ants   <= next_ants;
        held_cap[0] <= next_cap_0;
        held_cap[1] <= next_cap_1;
      end
      if (head_finish) begin
        finished_q    <= 1'b1;
        invalid_ahead <= next_invalid_ahead;
        retire_wait   <= next_invalid_ahead;
      end else begin
        if (retire_now) finished_q <= 1'b0;
        if (invalid_ahead != '0) invalid_ahead <= invalid_ahead - 1'b1;
      end
      head_retired <= retire_now;
    end
  end

  // unit under proof at the reduced sizes
  always @* begin
    slv_q0 = '0;
    for (int user = 0; user < Users; user++) begin
      slv_q0[user*PFD_GAIN_W] = q0_nonzero[user];
    end
  end

  pfd_sch_seq #(
      .USERS          (Users),
      .CONTEXT_LATENCY(ContextLatency)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .head_valid       (1'b1),
      .head_ready       (next_ready),
      .head_code        (next_code),
      .head_desc        (head_desc),
      .head_sslot       (1'b0),
      .head_eslot       (1'b0),
      .head_shift       (4'd0),
      .head_abort       (head_abort),
      .head_retired     (head_retired),
      .head_slot_release(head_slot_release),
      .head_finish      (head_finish),
      .finish_code      (finish_code),
      .finish_crc       (finish_crc),
      .finish_iters     (finish_iters),
      .finish_pivots    (finish_pivots),
      .slot_n0          ('0),
      .slot_eh          ('0),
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
      .slv_out_valid    (1'b0),
      .slv_out_clamps   (3'd0),
      .slv_q0_valid     (slv_q0_valid),
      .slv_q0           (slv_q0),
      .ic_sh_valid      (ic_sh_valid),
      .ic_sh            ('0),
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
      .ilv_assign_ready (ilv_assign_ready),
      .map_var_valid    (map_var_valid),
      .map_var_user     (map_var_user),
      .map_var          ('0),
      .map_sv_peak      ('0),
      .sch_gather_start (sch_gather_start),
      .sch_gather_user  (sch_gather_user),
      .gather_user      (gather_user),
      .ilv_gather_valid (ilv_gather_valid),
      .ilv_gather_last  (ilv_gather_last),
      .dec_done_valid   (dec_done_valid),
      .dec_done_user    (dec_done_user),
      .dec_done_crc     (dec_done_crc),
      .sch_rel_valid    (sch_rel_valid),
      .sch_rel_send     (sch_rel_send),
      .sch_rel_header   (sch_rel_header),
      .dec_bits_idle    (dec_bits_idle),
      .parity_event     (parity_event),
      .ctl_proc_timeout (32'(ctl_proc_timeout)),
      .progress         (progress),
      .sch_dec_drop     (sch_dec_drop),
      .sch_flush        (sch_flush),
      .proc_clear       (proc_clear),
      .busy_proc        (busy_proc)
  );

  // a latency counts the cycles after its event that are not stall cycles
  function automatic age_t older(input age_t age);
    older = (age == age_t'(AgeMax) || stall) ? age : age + 1'b1;
  endfunction

  logic job_begin;
  logic soft_go;
  logic gather_pop;
  logic feed_first;
  logic feed_next;

  assign job_begin  = u_seq.job_begin;
  assign soft_go    = sch_fwd_start && sch_fwd_src;
  assign gather_pop = ilv_gather_valid && ilv_gather_last;
  assign feed_first = inv_hold_release;
  assign feed_next  = inv_read_start;

  // forward engine, pass, inverse engine and packet path
  logic fwd_seen;
  age_t fwd_age;
  logic pass_seen;
  age_t pass_age;
  logic q0_got;
  logic sh_got;
  logic hold_done;
  age_t last_wait;
  logic read_seen;
  age_t read_age;
  age_t assign_wait;
  logic bits_seen;
  age_t bits_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_seen    <= 1'b0;
      fwd_age     <= '0;
      pass_seen   <= 1'b0;
      pass_age    <= '0;
      q0_got      <= 1'b0;
      sh_got      <= 1'b0;
      hold_done   <= 1'b0;
      last_wait   <= '0;
      read_seen   <= 1'b0;
      read_age    <= '0;
      assign_wait <= '0;
      bits_seen   <= 1'b0;
      bits_age    <= '0;
    end else begin
      fwd_seen  <= !proc_clear && (fwd_seen || sch_fwd_start);
      fwd_age   <= sch_fwd_start ? age_t'(1) : older(fwd_age);
      pass_seen <= !proc_clear && (pass_seen || pass_start);
      pass_age  <= pass_start ? age_t'(1) : older(pass_age);
      q0_got    <= !pass_start && (q0_got || slv_q0_valid);
      sh_got    <= !pass_start && (sh_got || ic_sh_valid);
      hold_done <= !pass_start && (hold_done || inv_hold_release);
      last_wait <= inv_last_ok ? '0 : older(last_wait);
      read_seen <= !proc_clear && (read_seen || inv_read_start);
      read_age  <= inv_read_start ? age_t'(1) : older(read_age);
      assign_wait <= (u_seq.u_feed.assigning && !ilv_assign_ready) ? older(assign_wait) : '0;
      bits_seen <= bits_seen || sch_rel_valid != '0 || sch_dec_drop;
      bits_age  <= (sch_rel_valid != '0 || sch_dec_drop) ? age_t'(1) : older(bits_age);
    end
  end

  // users fed to the inverse engine in the iteration
  logic [Users-1:0] fed;
  logic [Users-1:0] decided;
  logic [Users-1:0] var_got;
  age_t             dec_age  [Users];
  logic [      2:0] done_user[    2];
  logic [      2:0] var_user [    2];
  logic [Users-1:0] done_now;
  logic [Users-1:0] var_now;

  always @* begin
    done_now = '0;
    var_now  = '0;
    for (int lane = 0; lane < 2; lane++) begin
      done_user[lane] = dec_done_user[lane*3+:3];
      var_user[lane]  = map_var_user[lane*3+:3];
      for (int user = 0; user < Users; user++) begin
        if (dec_done_valid[lane] && done_user[lane] == 3'(user)) done_now[user] = 1'b1;
        if (map_var_valid[lane] && var_user[lane] == 3'(user)) var_now[user] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fed     <= '0;
      decided <= '0;
      var_got <= '0;
      for (int user = 0; user < Users; user++) dec_age[user] <= '0;
    end else if (pass_start || job_begin || proc_clear) begin
      fed     <= '0;
      decided <= '0;
      var_got <= '0;
    end else begin
      decided <= decided | done_now;
      var_got <= var_got | var_now;
      for (int user = 0; user < Users; user++) begin
        if ((feed_first && inv_stream_user == 3'(user)) || (feed_next && inv_read_user == 3'(user))) begin
          fed[user]     <= 1'b1;
          dec_age[user] <= age_t'(1);
        end else begin
          dec_age[user] <= older(dec_age[user]);
        end
      end
    end
  end

  // gathers handed to pfd_ilv and started in the forward engine
  logic [1:0] gather_count;
  logic [1:0] gather_started;
  age_t       gather_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_count   <= '0;
      gather_started <= '0;
      gather_age     <= '0;
    end else if (proc_clear) begin
      gather_count   <= '0;
      gather_started <= '0;
    end else begin
      gather_count <= gather_count + 2'(sch_gather_start) - 2'(gather_pop);
      gather_started <= gather_started + 2'(soft_go) - 2'(gather_pop);
      gather_age <= (gather_pop || (soft_go && gather_started == '0)) ? age_t'(1) : older(
          gather_age
      );
    end
  end

  // the packet path is not flushed, so its bound holds during a flush too
  always @* begin
    if (rst_n) begin
      bits_idle : assume (dec_bits_idle || (bits_seen && bits_age <= age_t'(LBits)));
    end
  end

  // pfd_sch masks the valid and ready inputs of the processing path while the job is flushed
  always @* begin
    if (rst_n && proc_clear) begin
      masked_in_flush :
      assume (!slv_q0_valid && !ic_sh_valid && !ilv_assign_ready && map_var_valid == '0 && !ilv_gather_valid &&
          dec_done_valid == '0 && !parity_event);
    end
  end

  // responders, constrained while the job is not flushed
  always @* begin
    if (rst_n && !proc_clear) begin
      forward_idle : assume (fft_fwd_idle || (fwd_seen && fwd_age <= age_t'(LFwd)));
      pass_ends : assume (!pass_busy || (pass_seen && pass_age <= age_t'(LPass)));
      gains_after_pass : assume (!slv_q0_valid || !pass_busy);
      gains_come : assume (!(pass_seen && pass_age >= age_t'(LPass) && !q0_got) || slv_q0_valid);
      shifts_come : assume (!(pass_seen && pass_age >= age_t'(LPass) && !sh_got) || ic_sh_valid);
      hold_comes : assume (!(pass_seen && pass_age >= age_t'(LPass) && !hold_done) || inv_hold);
      last_ok_comes : assume (inv_last_ok || last_wait < age_t'(LInv));
      read_ends : assume (!inv_read_busy || (read_seen && read_age <= age_t'(LInv)));
      assign_comes :
      assume (!u_seq.u_feed.assigning || ilv_assign_ready || assign_wait < age_t'(LAssign));
      gather_ends : assume (!gather_pop || gather_started != '0);
      gather_comes :
      assume (!(gather_started != '0 && gather_age >= age_t'(LGather)) || gather_pop);
      for (int lane = 0; lane < 2; lane++) begin
        assume (!dec_done_valid[lane] || (32'(done_user[lane]) < Users && fed[2'(done_user[lane])] &&
            !decided[2'(done_user[lane])]));
        assume (!map_var_valid[lane] || (32'(var_user[lane]) < Users && fed[2'(var_user[lane])] &&
            !var_got[2'(var_user[lane])]));
      end
      decision_once : assume (!(dec_done_valid == 2'b11 && done_user[0] == done_user[1]));
      variance_once : assume (!(map_var_valid == 2'b11 && var_user[0] == var_user[1]));
      for (int user = 0; user < Users; user++) begin
        assume (!(fed[user] && !decided[user] && dec_age[user] >= age_t'(LDec)) || done_now[user]);
        assume (!(fed[user] && !var_got[user] && dec_age[user] >= age_t'(LDec)) || var_now[user]);
      end
    end
  end

  // step bounds
  localparam int StepFront = LFwd + 1;
  localparam int StepFirst = LPass + ContextLatency + LAssign + LInv + 4;
  localparam int StepNext = LAssign + LInv + 4;
  localparam int StepDecide = LDec + 3;
  localparam int StepGather = LFwd + LGather + 2;
  localparam int StepDrain = LBits + 8;
  localparam int StepFlush = LBits + 16;

  function automatic int ones(input logic [3:0] mask);
    ones = 0;
    for (int index = 0; index < 4; index++) ones += int'(mask[index]);
  endfunction

  int antennas;
  int users;
  int iterations;

  always @* begin
    antennas   = ones(held_ants);
    users      = ones(4'(held_users));
    iterations = 0;
    for (int user = 0; user < Users; user++) begin
      if (held_users[user] && int'(held_cap[user]) > iterations) iterations = int'(held_cap[user]);
    end
  end

  // each step is timed from the event that starts it
  localparam logic [2:0] StateFront = 3'd1;
  localparam logic [2:0] StateIter = 3'd2;
  localparam logic [2:0] StateDrain = 3'd3;
  localparam logic [2:0] StateDone = 3'd4;
  localparam logic [2:0] FeedFirst = 3'd1;
  localparam logic [2:0] FeedHold = 3'd2;
  localparam logic [2:0] FeedDone = 3'd6;

  typedef logic [4:0] step_t;

  function automatic step_t later(input step_t age);
    later = (age == '1 || stall) ? age : age + 1'b1;
  endfunction

  logic feed_event;
  logic decided_all;
  logic decided_was;
  logic clear_was;
  logic step_restart;
  step_t front_age;
  step_t feed_age;
  step_t gather_step_age;
  step_t step_age;
  logic [2:0] front_starts;
  logic [2:0] late_gathers;
  logic [2:0] passes;

  assign feed_event   = inv_hold_release || inv_read_start;
  assign decided_all  = u_seq.feed_done && u_seq.all_decided;
  assign step_restart = job_begin || u_seq.job_end || head_finish || (proc_clear && !clear_was);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_was     <= 1'b0;
      clear_was       <= 1'b0;
      front_age       <= '0;
      feed_age        <= '0;
      gather_step_age <= '0;
      step_age        <= '0;
      front_starts    <= '0;
      late_gathers    <= '0;
      passes          <= '0;
    end else begin
      decided_was <= decided_all;
      clear_was <= proc_clear;
      front_age <= (job_begin || sch_fwd_start) ? step_t'(1) : later(front_age);
      feed_age <= (pass_start || feed_event) ? step_t'(1) : later(feed_age);
      gather_step_age <= (soft_go || (decided_all && !decided_was)) ? step_t'(1) : later(
          gather_step_age
      );
      step_age <= step_restart ? step_t'(1) : later(step_age);
      if (job_begin) begin
        front_starts <= '0;
      end else if (u_seq.proc_q == StateFront && sch_fwd_start && front_starts != '1) begin
        front_starts <= front_starts + 1'b1;
      end
      if (pass_start) begin
        late_gathers <= '0;
      end else if (decided_all && soft_go && late_gathers != '1) begin
        late_gathers <= late_gathers + 1'b1;
      end
      if (job_begin) begin
        passes <= '0;
      end else if (pass_start && passes != '1) begin
        passes <= passes + 1'b1;
      end
    end
  end

  logic iterating;

  assign iterating = u_seq.proc_q == StateIter && !proc_clear;

  always @* begin
    if (rst_n) begin
      front_step :
      assert (!(u_seq.proc_q == StateFront && !proc_clear) || 32'(front_age) <= StepFront);
      front_starts_within :
      assert (u_seq.proc_q != StateFront || 32'(front_starts) <= antennas + 2);
      first_input_step :
      assert (!(iterating && (u_seq.u_feed.feed_q == FeedFirst || u_seq.u_feed.feed_q == FeedHold)) ||
          32'(feed_age) <= StepFirst);
      next_input_step :
      assert (!(iterating && u_seq.u_feed.feed_q != FeedFirst && u_seq.u_feed.feed_q != FeedHold &&
          u_seq.u_feed.feed_q != FeedDone) || 32'(feed_age) <= StepNext);
      decide_step :
      assert (!(iterating && u_seq.u_feed.feed_q == FeedDone && !u_seq.all_decided) ||
          32'(feed_age) <= StepDecide);
      gather_step :
      assert (!(iterating && decided_all && decided_was) || 32'(gather_step_age) <= StepGather);
      late_gathers_within : assert (!iterating || 32'(late_gathers) <= users);
      drain_step :
      assert (!(u_seq.proc_q == StateDrain && !proc_clear) || 32'(step_age) <= StepDrain);
      flush_step :
      assert (!(proc_clear && clear_was && u_seq.proc_q != StateDone) || 32'(step_age) <= StepFlush);
      retire_step :
      assert (u_seq.proc_q != StateDone || 32'(step_age) <= 32'(retire_wait) + 2);
      passes_within_cap : assert (seq_idle || 32'(passes) <= iterations);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (head_retired && passes == 3'(Cap) && users == Users && antennas == 2);
      cover (head_retired && proc_clear && u_seq.fail_code_q == 4'(PFD_ST_WATCHDOG));
      cover (head_retired && u_seq.fail_q && u_seq.fail_code_q == 4'(PFD_ST_ABORTED));
      cover (head_retired && 32'(retire_wait) == MaxInvalidAhead);
      cover (job_begin && gather_count != '0);
      cover (iterating && decided_all && late_gathers == 3'(Users));
    end
  end

endmodule
