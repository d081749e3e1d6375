module pfd_sch_seq (
    clk,
    rst_n,
    head_valid,
    head_ready,
    head_code,
    head_desc,
    head_sslot,
    head_eslot,
    head_shift,
    head_retired,
    head_slot_release,
    head_finish,
    finish_code,
    finish_crc,
    finish_iters,
    finish_pivots,
    slot_n0,
    slot_eh,
    fft_fwd_idle,
    sch_fwd_start,
    sch_fwd_src,
    sch_fwd_slot,
    sch_fwd_ant,
    sch_fwd_shift,
    fwd_push_stream,
    r_complete,
    pass_start,
    pass_users,
    pass_ants,
    pass_fb,
    pass_busy,
    sch_pass_users,
    sch_pass_ants,
    sch_pass_n0,
    sch_pass_var,
    sch_pass_fb,
    sch_pass_eh,
    sch_pass_s,
    sch_pass_sv,
    slv_out_valid,
    slv_out_clamps,
    slv_q0_valid,
    slv_q0,
    ic_sh_valid,
    ic_sh,
    inv_stream_user,
    inv_hold,
    inv_hold_release,
    inv_read_start,
    inv_read_user,
    inv_read_busy,
    inv_last_ok,
    sh_bus,
    q0_bus,
    fb,
    sch_ctx_valid,
    sch_ctx_user,
    sch_ctx_mode,
    sch_ctx_q0,
    sch_ctx_var,
    sch_ctx_sh,
    sch_assign_valid,
    sch_assign_user,
    sch_assign_lane,
    sch_assign_bank,
    sch_assign_mode,
    ilv_assign_ready,
    map_var_valid,
    map_var_user,
    map_var,
    map_sv_peak,
    sch_gather_start,
    sch_gather_user,
    gather_user,
    ilv_gather_valid,
    ilv_gather_last,
    dec_done_valid,
    dec_done_user,
    dec_done_crc,
    sch_rel_valid,
    sch_rel_send,
    sch_rel_header,
    dec_bits_idle,
    parity_event,
    busy_proc
);

  `include "pfd_defs.vh"

  localparam integer USER_W = 3;
  localparam integer CODE_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer ITER_W = 4;
  localparam integer CAP_W = 4;
  localparam integer BANK_W = 4;
  localparam integer PIVOTS_W = 16;
  localparam integer STREAM_W = 4;
  localparam integer AGE_W = 5;
  localparam integer LANES = 2;

  localparam [CODE_W-1:0] CODE_OK = PFD_ST_OK[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_CRC = PFD_ST_CRC[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_PARITY = PFD_ST_PARITY[CODE_W-1:0];
  localparam [PFD_VAR_W-1:0] VAR_ONE = PFD_VAR_ONE[PFD_VAR_W-1:0];
  localparam [AGE_W-1:0] CONTEXT_WAIT = PFD_MAP_CTX_LATENCY[AGE_W-1:0];
  localparam [ITER_W-1:0] FIRST_ITERATION = 1;
  localparam [STREAM_W-1:0] FIRST_VBAR_STREAM = PFD_NA[STREAM_W-1:0];

  // job states
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_FRONT = 3'd1;
  localparam [2:0] P_ITER = 3'd2;
  localparam [2:0] P_DRAIN = 3'd3;
  localparam [2:0] P_DONE = 3'd4;

  // inverse feed states
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_FIRST = 3'd1;
  localparam [2:0] F_HOLD = 3'd2;
  localparam [2:0] F_NEXT = 3'd3;
  localparam [2:0] F_ASSIGN = 3'd4;
  localparam [2:0] F_START = 3'd5;
  localparam [2:0] F_DONE = 3'd6;

  // context states
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_WAIT = 2'd1;
  localparam [1:0] C_LOAD = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire head_valid;
  input wire head_ready;
  input wire [CODE_W-1:0] head_code;
  input wire [PFD_DESC_W-1:0] head_desc;
  input wire head_sslot;
  input wire head_eslot;
  input wire [SHIFT_W-1:0] head_shift;
  input wire head_retired;
  output wire head_slot_release;
  output wire head_finish;
  output wire [CODE_W-1:0] finish_code;
  output wire [PFD_NU-1:0] finish_crc;
  output wire [PFD_NU*ITER_W-1:0] finish_iters;
  output wire [PIVOTS_W-1:0] finish_pivots;
  input wire [2*PFD_N0_W-1:0] slot_n0;
  input wire [2*PFD_EH_W-1:0] slot_eh;
  input wire fft_fwd_idle;
  output wire sch_fwd_start;
  output wire sch_fwd_src;
  output wire sch_fwd_slot;
  output wire [1:0] sch_fwd_ant;
  output wire [SHIFT_W-1:0] sch_fwd_shift;
  output wire [STREAM_W-1:0] fwd_push_stream;
  input wire [PFD_NA-1:0] r_complete;
  output wire pass_start;
  output wire [PFD_NU-1:0] pass_users;
  output wire [PFD_NA-1:0] pass_ants;
  output wire [PFD_NU-1:0] pass_fb;
  input wire pass_busy;
  output reg [PFD_NU-1:0] sch_pass_users;
  output reg [PFD_NA-1:0] sch_pass_ants;
  output reg [PFD_N0_W-1:0] sch_pass_n0;
  output reg [PFD_VAR_BUS_W-1:0] sch_pass_var;
  output reg [PFD_NU-1:0] sch_pass_fb;
  output reg [PFD_EH_W-1:0] sch_pass_eh;
  output reg [SHIFT_W-1:0] sch_pass_s;
  output reg [PFD_NU*SHIFT_W-1:0] sch_pass_sv;
  input wire slv_out_valid;
  input wire [2:0] slv_out_clamps;
  input wire slv_q0_valid;
  input wire [PFD_Q0_BUS_W-1:0] slv_q0;
  input wire ic_sh_valid;
  input wire [PFD_SH_BUS_W-1:0] ic_sh;
  output wire [USER_W-1:0] inv_stream_user;
  input wire inv_hold;
  output wire inv_hold_release;
  output wire inv_read_start;
  output wire [USER_W-1:0] inv_read_user;
  input wire inv_read_busy;
  input wire inv_last_ok;
  output wire [PFD_SH_BUS_W-1:0] sh_bus;
  output wire [PFD_Q0_BUS_W-1:0] q0_bus;
  output wire [PFD_NU-1:0] fb;
  output reg sch_ctx_valid;
  output reg [USER_W-1:0] sch_ctx_user;
  output reg sch_ctx_mode;
  output reg [PFD_GAIN_W-1:0] sch_ctx_q0;
  output reg [PFD_VAR_W-1:0] sch_ctx_var;
  output reg [PFD_SHIFT_W-1:0] sch_ctx_sh;
  output wire sch_assign_valid;
  output reg [USER_W-1:0] sch_assign_user;
  output reg sch_assign_lane;
  output reg [BANK_W-1:0] sch_assign_bank;
  output reg sch_assign_mode;
  input wire ilv_assign_ready;
  input wire [LANES-1:0] map_var_valid;
  input wire [LANES*USER_W-1:0] map_var_user;
  input wire [LANES*PFD_VAR_W-1:0] map_var;
  input wire [LANES*PFD_SV_W-1:0] map_sv_peak;
  output wire sch_gather_start;
  output wire [USER_W-1:0] sch_gather_user;
  output wire [USER_W-1:0] gather_user;
  input wire ilv_gather_valid;
  input wire ilv_gather_last;
  input wire [LANES-1:0] dec_done_valid;
  input wire [LANES*USER_W-1:0] dec_done_user;
  input wire [LANES-1:0] dec_done_crc;
  output reg [LANES-1:0] sch_rel_valid;
  output reg [LANES-1:0] sch_rel_send;
  output reg [LANES*PFD_BITS_W-1:0] sch_rel_header;
  input wire dec_bits_idle;
  input wire parity_event;
  output wire busy_proc;

  function [USER_W-1:0] lowest_user;
    input [PFD_NU-1:0] mask;
    integer position;
    begin
      lowest_user = {USER_W{1'b0}};
      for (position = PFD_NU - 1; position >= 0; position = position - 1) begin
        if (mask[position]) begin
          lowest_user = position[USER_W-1:0];
        end
      end
    end
  endfunction

  function [1:0] lowest_ant;
    input [PFD_NA-1:0] mask;
    integer position;
    begin
      lowest_ant = 2'd0;
      for (position = PFD_NA - 1; position >= 0; position = position - 1) begin
        if (mask[position]) begin
          lowest_ant = position[1:0];
        end
      end
    end
  endfunction

  // transform input shift from a peak, as for the antennas
  function [SHIFT_W-1:0] input_shift;
    input [PFD_SV_W-1:0] peak;
    integer position;
    reg [SHIFT_W-1:0] length;
    begin
      length = {SHIFT_W{1'b0}};
      for (position = 0; position < PFD_SV_W - 1; position = position + 1) begin
        if (peak[position]) begin
          length = position[SHIFT_W-1:0] + 1'b1;
        end
      end
      if (peak[PFD_SV_W-1] || (length == {SHIFT_W{1'b0}})) begin
        input_shift = {SHIFT_W{1'b0}};
      end else begin
        input_shift = 4'd15 - length;
      end
    end
  endfunction

  // descriptor fields of the head job
  wire [PFD_TAG_W-1:0] job_tag = head_desc[PFD_D_TAG+:PFD_TAG_W];
  wire [PFD_NU-1:0] job_users = head_desc[PFD_D_USERS+:PFD_NU];
  wire [PFD_NA-1:0] job_ants = head_desc[PFD_D_ANTS+:PFD_NA];
  reg [PFD_NU*CAP_W-1:0] job_caps;
  reg [PFD_NU*BANK_W-1:0] job_banks;
  reg [PFD_NU-1:0] job_modes;
  integer user;

  always @* begin
    for (user = 0; user < PFD_NU; user = user + 1) begin
      job_caps[user*CAP_W+:CAP_W] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:CAP_W];
      job_banks[user*BANK_W+:BANK_W] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_BANK+:BANK_W];
      job_modes[user] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_MODE];
    end
  end

  reg [2:0] proc_q;
  reg [2:0] feed_q;
  reg [1:0] ctx_state_q;
  reg [ITER_W-1:0] iteration_q;
  reg [PFD_NA-1:0] front_left_q;
  reg slot_released_q;
  reg parity_q;
  reg [1:0] drain_q;

  // per-user state
  reg [PFD_VAR_BUS_W-1:0] var_q;
  reg [PFD_VAR_BUS_W-1:0] var_new_q;
  reg [PFD_NU*SHIFT_W-1:0] sv_q;
  reg [PFD_NU*SHIFT_W-1:0] sv_new_q;
  reg [PFD_Q0_BUS_W-1:0] q0_q;
  reg [PFD_SH_BUS_W-1:0] sh_q;
  reg [PFD_NU*ITER_W-1:0] iters_q;
  reg [PFD_NU-1:0] fb_q;
  reg [PFD_NU-1:0] released_q;
  reg [PFD_NU-1:0] crc_ok_q;
  reg [PFD_NU-1:0] running_q;
  reg [PFD_NU-1:0] decided_q;
  reg [PFD_NU-1:0] continue_q;
  reg [PFD_NU-1:0] var_ready_q;
  reg [PFD_NU-1:0] issued_q;
  reg [PFD_NU-1:0] gathered_q;
  reg q0_seen_q;
  reg sh_seen_q;
  reg [PIVOTS_W-1:0] pivots_q;
  reg [USER_W-1:0] queue_user_q[0:1];
  reg [1:0] queue_count_q;
  reg [1:0] queue_fwd_q;

  // job start
  wire job_begin = (proc_q == P_IDLE) && head_ready;
  wire job_ok = (head_code == CODE_OK);
  wire [PFD_NU-1:0] next_running = job_users & ~released_q;

  // front transform, the job's antennas one after the other
  wire [1:0] front_ant = lowest_ant(front_left_q);
  wire [PFD_NA-1:0] front_bit = {{(PFD_NA - 1) {1'b0}}, 1'b1} << front_ant;
  wire front_go = (proc_q == P_FRONT) && fft_fwd_idle && (queue_fwd_q == queue_count_q);
  wire front_end = front_go && (front_left_q == front_bit);

  // feedback gathers. A decided user is gathered at once while any user of the iteration may still
  // go on, because pfd_ilv reuses its soft-value buffer two users later on the lane.
  wire any_continue = |continue_q;
  reg [PFD_NU-1:0] may_continue;

  always @* begin
    for (user = 0; user < PFD_NU; user = user + 1) begin
      may_continue[user] = running_q[user] && !decided_q[user] &&
          (job_caps[user*CAP_W+:CAP_W] > iteration_q);
    end
  end

  wire gather_wanted = any_continue || (|may_continue);
  wire [PFD_NU-1:0] gather_pending = decided_q & var_ready_q & ~issued_q &
      (continue_q | {PFD_NU{gather_wanted}});
  wire [USER_W-1:0] gather_pick = lowest_user(gather_pending);

  // pfd_ilv takes a gather while another runs, and the forward engine starts each one when it is
  // idle, which is no later than the last beat of the one before
  wire gather_go = (proc_q != P_IDLE) && (queue_count_q != 2'd2) && (|gather_pending);
  wire [USER_W-1:0] soft_user = queue_user_q[queue_fwd_q[0]];
  wire soft_go = fft_fwd_idle && (queue_fwd_q != queue_count_q);
  wire gather_pop = ilv_gather_valid && ilv_gather_last;

  // iteration end and the barrier before the next pass
  wire all_decided = ((decided_q & running_q) == running_q);
  wire all_gathered = ((gathered_q & running_q) == running_q);
  wire iteration_end = (proc_q == P_ITER) && (feed_q == F_DONE) && !pass_busy && all_decided &&
      (!any_continue || all_gathered);
  wire next_pass = iteration_end && any_continue;
  wire job_end = iteration_end && !any_continue;
  assign pass_start = front_end || next_pass;

  // contexts for the time pass, first iterating user first
  reg [PFD_NU-1:0] ctx_left_q;
  reg [AGE_W-1:0] ctx_age_q;
  reg ctx_started_q;
  wire [USER_W-1:0] ctx_pick = lowest_user(ctx_left_q);
  wire ctx_load = (ctx_state_q == C_LOAD);
  wire ctx_ready = ctx_started_q && (ctx_age_q >= CONTEXT_WAIT);

  // inverse feed and lane assignment in user order
  reg [PFD_NU-1:0] feed_left_q;
  reg [USER_W-1:0] stream_user_q;
  wire assigning = (feed_q == F_FIRST) || (feed_q == F_ASSIGN);
  wire assign_take = assigning && ilv_assign_ready;
  wire hold_release = (feed_q == F_HOLD) && inv_hold && ctx_ready && inv_last_ok;
  wire [USER_W-1:0] feed_pick = lowest_user(feed_left_q);
  wire [USER_W-1:0] first_user = lowest_user(next_running);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_q          <= P_IDLE;
      iteration_q     <= FIRST_ITERATION;
      front_left_q    <= {PFD_NA{1'b0}};
      slot_released_q <= 1'b0;
      drain_q         <= 2'd0;
    end else begin
      case (proc_q)
        P_IDLE: begin
          if (job_begin) begin
            proc_q          <= job_ok ? P_FRONT : P_DONE;
            iteration_q     <= FIRST_ITERATION;
            front_left_q    <= job_ants;
            slot_released_q <= !job_ok;
          end
        end
        P_FRONT: begin
          if (front_go) begin
            front_left_q <= front_left_q & ~front_bit;
          end
          if (front_end) begin
            proc_q <= P_ITER;
          end
        end
        P_ITER: begin
          if (next_pass) begin
            iteration_q <= iteration_q + 1'b1;
          end
          if (job_end) begin
            proc_q  <= P_DRAIN;
            drain_q <= 2'd0;
          end
        end
        P_DRAIN: begin
          if (drain_q != 2'd3) begin
            drain_q <= drain_q + 1'b1;
          end else if (dec_bits_idle) begin
            proc_q <= P_DONE;
          end
        end
        default: begin
          if (head_retired) begin
            proc_q <= P_IDLE;
          end
        end
      endcase

      if (head_slot_release) begin
        slot_released_q <= 1'b1;
      end
    end
  end

  // the sample slot is free once every antenna spectrum is written
  assign head_slot_release = (job_begin && !job_ok) ||
      ((proc_q == P_ITER) && !slot_released_q && ((r_complete & job_ants) == job_ants));

  // parity errors mark the job in processing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else if (job_begin) begin
      parity_q <= 1'b0;
    end else if (parity_event && (proc_q != P_IDLE)) begin
      parity_q <= 1'b1;
    end
  end

  // pass configuration, stable during the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_pass_users <= {PFD_NU{1'b0}};
      sch_pass_ants  <= {PFD_NA{1'b0}};
      sch_pass_n0    <= {PFD_N0_W{1'b0}};
      sch_pass_var   <= {PFD_VAR_BUS_W{1'b0}};
      sch_pass_fb    <= {PFD_NU{1'b0}};
      sch_pass_eh    <= {PFD_EH_W{1'b0}};
      sch_pass_s     <= {SHIFT_W{1'b0}};
      sch_pass_sv    <= {(PFD_NU * SHIFT_W) {1'b0}};
    end else if (pass_start) begin
      sch_pass_users <= job_users;
      sch_pass_ants  <= job_ants;
      sch_pass_n0    <= slot_n0[head_eslot*PFD_N0_W+:PFD_N0_W];
      sch_pass_var   <= var_q;
      sch_pass_fb    <= fb_q;
      sch_pass_eh    <= slot_eh[head_eslot*PFD_EH_W+:PFD_EH_W];
      sch_pass_s     <= head_shift;
      sch_pass_sv    <= sv_q;
    end
  end

  // gains, shifts and pivot clamps of the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q0_q      <= {PFD_Q0_BUS_W{1'b0}};
      sh_q      <= {PFD_SH_BUS_W{1'b0}};
      q0_seen_q <= 1'b0;
      sh_seen_q <= 1'b0;
      pivots_q  <= {PIVOTS_W{1'b0}};
    end else begin
      if (pass_start) begin
        q0_seen_q <= 1'b0;
        sh_seen_q <= 1'b0;
        pivots_q  <= {PIVOTS_W{1'b0}};
      end else begin
        if (slv_q0_valid) begin
          q0_q      <= slv_q0;
          q0_seen_q <= 1'b1;
        end
        if (ic_sh_valid) begin
          sh_q      <= ic_sh;
          sh_seen_q <= 1'b1;
        end
        if (slv_out_valid) begin
          if ({1'b0, pivots_q} + {{(PIVOTS_W - 2) {1'b0}}, slv_out_clamps} > {1'b0, {PIVOTS_W{1'b1}}}) begin
            pivots_q <= {PIVOTS_W{1'b1}};
          end else begin
            pivots_q <= pivots_q + {{(PIVOTS_W - 3) {1'b0}}, slv_out_clamps};
          end
        end
      end
    end
  end

  // context loads once the gains and shifts are final
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q   <= C_IDLE;
      ctx_left_q    <= {PFD_NU{1'b0}};
      ctx_age_q     <= {AGE_W{1'b0}};
      ctx_started_q <= 1'b0;
      sch_ctx_valid <= 1'b0;
      sch_ctx_user  <= {USER_W{1'b0}};
      sch_ctx_mode  <= 1'b0;
      sch_ctx_q0    <= {PFD_GAIN_W{1'b0}};
      sch_ctx_var   <= {PFD_VAR_W{1'b0}};
      sch_ctx_sh    <= {PFD_SHIFT_W{1'b0}};
    end else begin
      sch_ctx_valid <= ctx_load;
      if (ctx_started_q && (ctx_age_q != {AGE_W{1'b1}})) begin
        ctx_age_q <= ctx_age_q + 1'b1;
      end
      if (pass_start) begin
        ctx_state_q   <= C_WAIT;
        ctx_left_q    <= next_running;
        ctx_age_q     <= {AGE_W{1'b0}};
        ctx_started_q <= 1'b0;
      end else begin
        case (ctx_state_q)
          C_WAIT: begin
            if (q0_seen_q && sh_seen_q) begin
              ctx_state_q <= C_LOAD;
            end
          end
          C_LOAD: begin
            ctx_started_q <= 1'b1;
            ctx_left_q[ctx_pick] <= 1'b0;
            if (ctx_left_q == ({{(PFD_NU - 1) {1'b0}}, 1'b1} << ctx_pick)) begin
              ctx_state_q <= C_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
      if (ctx_load) begin
        sch_ctx_user <= ctx_pick;
        sch_ctx_mode <= job_modes[ctx_pick];
        sch_ctx_q0   <= q0_q[ctx_pick*PFD_GAIN_W+:PFD_GAIN_W];
        sch_ctx_var  <= var_q[ctx_pick*PFD_VAR_W+:PFD_VAR_W];
        sch_ctx_sh   <= sh_q[ctx_pick*PFD_SHIFT_W+:PFD_SHIFT_W];
      end
    end
  end

  // inverse feed: the first user streams during the pass, the others follow from Y
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q          <= F_IDLE;
      feed_left_q     <= {PFD_NU{1'b0}};
      stream_user_q   <= {USER_W{1'b0}};
      sch_assign_user <= {USER_W{1'b0}};
      sch_assign_lane <= 1'b0;
      sch_assign_bank <= {BANK_W{1'b0}};
      sch_assign_mode <= 1'b0;
    end else begin
      if (pass_start) begin
        feed_q          <= F_FIRST;
        feed_left_q     <= next_running & ~({{(PFD_NU - 1) {1'b0}}, 1'b1} << first_user);
        stream_user_q   <= first_user;
        sch_assign_user <= first_user;
        sch_assign_lane <= 1'b0;
        sch_assign_bank <= job_banks[first_user*BANK_W+:BANK_W];
        sch_assign_mode <= job_modes[first_user];
      end else begin
        case (feed_q)
          F_FIRST: begin
            if (assign_take) begin
              feed_q <= F_HOLD;
            end
          end
          F_HOLD: begin
            if (hold_release) begin
              feed_q <= F_NEXT;
            end
          end
          F_NEXT: begin
            if (feed_left_q == {PFD_NU{1'b0}}) begin
              feed_q <= F_DONE;
            end else begin
              feed_q <= F_ASSIGN;
              feed_left_q[feed_pick] <= 1'b0;
              sch_assign_user <= feed_pick;
              sch_assign_lane <= !sch_assign_lane;
              sch_assign_bank <= job_banks[feed_pick*BANK_W+:BANK_W];
              sch_assign_mode <= job_modes[feed_pick];
            end
          end
          F_ASSIGN: begin
            if (assign_take) begin
              feed_q <= F_START;
            end
          end
          F_START: begin
            if (!inv_read_busy) begin
              feed_q <= F_NEXT;
            end
          end
          F_DONE: begin
            if (job_end) begin
              feed_q <= F_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // decoded blocks: release on a passed CRC or at the cap, a user without gain never passes
  reg [LANES-1:0] lane_release;
  reg [LANES-1:0] lane_crc_ok;
  reg [USER_W-1:0] lane_user[0:LANES-1];
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_user[lane] = dec_done_user[lane*USER_W+:USER_W];
      lane_crc_ok[lane] = dec_done_crc[lane] &&
          (q0_q[lane_user[lane]*PFD_GAIN_W+:PFD_GAIN_W] != {PFD_GAIN_W{1'b0}});
      lane_release[lane] = lane_crc_ok[lane] ||
          (iteration_q >= job_caps[lane_user[lane]*CAP_W+:CAP_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rel_valid  <= {LANES{1'b0}};
      sch_rel_send   <= {LANES{1'b0}};
      sch_rel_header <= {(LANES * PFD_BITS_W) {1'b0}};
    end else begin
      sch_rel_valid <= dec_done_valid;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (dec_done_valid[lane]) begin
          sch_rel_send[lane] <= lane_release[lane];
          sch_rel_header[lane*PFD_BITS_W+:PFD_BITS_W] <= {
            15'd0,
            job_modes[lane_user[lane]],
            iteration_q,
            lane_crc_ok[lane],
            lane_user[lane],
            job_tag
          };
        end
      end
    end
  end

  // user state across iterations
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_q       <= {PFD_VAR_BUS_W{1'b0}};
      var_new_q   <= {PFD_VAR_BUS_W{1'b0}};
      sv_q        <= {(PFD_NU * SHIFT_W) {1'b0}};
      sv_new_q    <= {(PFD_NU * SHIFT_W) {1'b0}};
      iters_q     <= {(PFD_NU * ITER_W) {1'b0}};
      fb_q        <= {PFD_NU{1'b0}};
      released_q  <= {PFD_NU{1'b0}};
      crc_ok_q    <= {PFD_NU{1'b0}};
      running_q   <= {PFD_NU{1'b0}};
      decided_q   <= {PFD_NU{1'b0}};
      continue_q  <= {PFD_NU{1'b0}};
      var_ready_q <= {PFD_NU{1'b0}};
      issued_q    <= {PFD_NU{1'b0}};
      gathered_q  <= {PFD_NU{1'b0}};
    end else begin
      if (job_begin) begin
        for (user = 0; user < PFD_NU; user = user + 1) begin
          var_q[user*PFD_VAR_W+:PFD_VAR_W] <= job_users[user] ? VAR_ONE : {PFD_VAR_W{1'b0}};
        end
        sv_q       <= {(PFD_NU * SHIFT_W) {1'b0}};
        iters_q    <= {(PFD_NU * ITER_W) {1'b0}};
        fb_q       <= {PFD_NU{1'b0}};
        released_q <= {PFD_NU{1'b0}};
        crc_ok_q   <= {PFD_NU{1'b0}};
        running_q  <= {PFD_NU{1'b0}};
        decided_q  <= {PFD_NU{1'b0}};
        continue_q <= {PFD_NU{1'b0}};
      end

      if (pass_start) begin
        running_q   <= next_running;
        decided_q   <= {PFD_NU{1'b0}};
        continue_q  <= {PFD_NU{1'b0}};
        var_ready_q <= {PFD_NU{1'b0}};
        issued_q    <= {PFD_NU{1'b0}};
        gathered_q  <= {PFD_NU{1'b0}};
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (dec_done_valid[lane]) begin
          iters_q[lane_user[lane]*ITER_W+:ITER_W] <= iteration_q;
          decided_q[lane_user[lane]] <= 1'b1;
          continue_q[lane_user[lane]] <= !lane_release[lane];
          released_q[lane_user[lane]] <= lane_release[lane];
          crc_ok_q[lane_user[lane]] <= lane_crc_ok[lane];
        end
        if (map_var_valid[lane]) begin
          var_new_q[map_var_user[lane*USER_W+:USER_W]*PFD_VAR_W+:PFD_VAR_W] <=
              map_var[lane*PFD_VAR_W+:PFD_VAR_W];
          sv_new_q[map_var_user[lane*USER_W+:USER_W]*SHIFT_W+:SHIFT_W] <= input_shift(
              map_sv_peak[lane*PFD_SV_W+:PFD_SV_W]
          );
          var_ready_q[map_var_user[lane*USER_W+:USER_W]] <= 1'b1;
        end
      end

      if (soft_go) begin
        gathered_q[soft_user] <= 1'b1;
      end
      if (gather_go) begin
        issued_q[gather_pick] <= 1'b1;
        fb_q[gather_pick] <= 1'b1;
        var_q[gather_pick*PFD_VAR_W+:PFD_VAR_W] <= var_new_q[gather_pick*PFD_VAR_W+:PFD_VAR_W];
        sv_q[gather_pick*SHIFT_W+:SHIFT_W] <= sv_new_q[gather_pick*SHIFT_W+:SHIFT_W];
      end
    end
  end

  // gathers handed to pfd_ilv, oldest first, and how many of them the forward engine has started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_user_q[0] <= {USER_W{1'b0}};
      queue_user_q[1] <= {USER_W{1'b0}};
      queue_count_q   <= 2'd0;
      queue_fwd_q     <= 2'd0;
    end else begin
      if (gather_pop) begin
        queue_user_q[0] <= queue_user_q[1];
      end
      if (gather_go) begin
        queue_user_q[queue_count_q[0]^gather_pop] <= gather_pick;
      end
      queue_count_q <= queue_count_q + {1'b0, gather_go} - {1'b0, gather_pop};
      queue_fwd_q   <= queue_fwd_q + {1'b0, soft_go} - {1'b0, gather_pop};
    end
  end

  // forward engine starts
  assign sch_fwd_start = front_go || soft_go;
  assign sch_fwd_src = soft_go;
  assign sch_fwd_slot = head_sslot;
  assign sch_fwd_ant = front_ant;
  assign sch_fwd_shift = soft_go ? sv_q[soft_user*SHIFT_W+:SHIFT_W] : head_shift;
  assign fwd_push_stream = soft_go ? (FIRST_VBAR_STREAM + {1'b0, soft_user}) : {2'b00, front_ant};
  assign pass_users = job_users;
  assign pass_ants = job_ants;
  assign pass_fb = fb_q;

  assign sch_gather_start = gather_go;
  assign sch_gather_user = gather_pick;
  assign gather_user = queue_user_q[0];

  assign inv_stream_user = stream_user_q;
  assign inv_hold_release = hold_release;
  assign inv_read_start = (feed_q == F_START) && !inv_read_busy;
  assign inv_read_user = sch_assign_user;
  assign sch_assign_valid = assign_take;
  assign sh_bus = sh_q;
  assign q0_bus = q0_q;
  assign fb = fb_q;

  assign head_finish = (job_begin && !job_ok) || ((proc_q == P_DRAIN) && (drain_q == 2'd3) && dec_bits_idle);
  assign finish_code = (proc_q != P_DRAIN) ? head_code : parity_q ? CODE_PARITY :
      ((crc_ok_q & job_users) == job_users) ? CODE_OK : CODE_CRC;
  assign finish_crc = (proc_q == P_DRAIN) ? crc_ok_q : {PFD_NU{1'b0}};
  assign finish_iters = (proc_q == P_DRAIN) ? iters_q : {(PFD_NU * ITER_W) {1'b0}};
  assign finish_pivots = (proc_q == P_DRAIN) ? pivots_q : {PIVOTS_W{1'b0}};
  assign busy_proc = (proc_q == P_FRONT) || (proc_q == P_ITER) || (proc_q == P_DRAIN);

  wire unused_head = head_valid;

endmodule
