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
    head_abort,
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
    ctl_proc_timeout,
    progress,
    sch_dec_drop,
    sch_flush,
    proc_clear,
    busy_proc
);

  `include "pfd_defs.vh"

  // reduced sizes for the completion time proof
  parameter integer USERS = PFD_NU;
  parameter integer CONTEXT_LATENCY = PFD_MAP_CTX_LATENCY;

  localparam integer VAR_BUS_W = USERS * PFD_VAR_W;
  localparam integer Q0_BUS_W = USERS * PFD_GAIN_W;
  localparam integer SH_BUS_W = USERS * PFD_SHIFT_W;

  localparam integer USER_W = 3;
  localparam integer CODE_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer ITER_W = 4;
  localparam integer BANK_W = 4;
  localparam integer PIVOTS_W = 16;
  localparam integer STREAM_W = 4;
  localparam integer LANES = 2;

  localparam [CODE_W-1:0] CODE_OK = PFD_ST_OK[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_CRC = PFD_ST_CRC[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_PARITY = PFD_ST_PARITY[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_ABORTED = PFD_ST_ABORTED[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_WATCHDOG = PFD_ST_WATCHDOG[CODE_W-1:0];
  localparam integer TIMER_W = 32;
  localparam [ITER_W-1:0] FIRST_ITERATION = 1;
  localparam [STREAM_W-1:0] FIRST_VBAR_STREAM = PFD_NA[STREAM_W-1:0];
  localparam integer FLUSH_W = 3;
  localparam integer FLUSH_LAST_COUNT = PFD_FLUSH_CYCLES - 1;
  localparam [FLUSH_W-1:0] FLUSH_LAST = FLUSH_LAST_COUNT[FLUSH_W-1:0];

  // job states
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_FRONT = 3'd1;
  localparam [2:0] P_ITER = 3'd2;
  localparam [2:0] P_DRAIN = 3'd3;
  localparam [2:0] P_DONE = 3'd4;
  localparam [2:0] P_HALT = 3'd5;
  localparam [2:0] P_FLUSH = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire head_valid;
  input wire head_ready;
  input wire [CODE_W-1:0] head_code;
  input wire [PFD_DESC_W-1:0] head_desc;
  input wire head_sslot;
  input wire head_eslot;
  input wire [SHIFT_W-1:0] head_shift;
  input wire head_abort;
  input wire head_retired;
  output wire head_slot_release;
  output wire head_finish;
  output wire [CODE_W-1:0] finish_code;
  output wire [USERS-1:0] finish_crc;
  output wire [USERS*ITER_W-1:0] finish_iters;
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
  output wire [USERS-1:0] pass_users;
  output wire [PFD_NA-1:0] pass_ants;
  output wire [USERS-1:0] pass_fb;
  input wire pass_busy;
  output reg [USERS-1:0] sch_pass_users;
  output reg [PFD_NA-1:0] sch_pass_ants;
  output reg [PFD_N0_W-1:0] sch_pass_n0;
  output reg [VAR_BUS_W-1:0] sch_pass_var;
  output reg [USERS-1:0] sch_pass_fb;
  output reg [PFD_EH_W-1:0] sch_pass_eh;
  output reg [SHIFT_W-1:0] sch_pass_s;
  output reg [USERS*SHIFT_W-1:0] sch_pass_sv;
  input wire slv_out_valid;
  input wire [2:0] slv_out_clamps;
  input wire slv_q0_valid;
  input wire [Q0_BUS_W-1:0] slv_q0;
  input wire ic_sh_valid;
  input wire [SH_BUS_W-1:0] ic_sh;
  output wire [USER_W-1:0] inv_stream_user;
  input wire inv_hold;
  output wire inv_hold_release;
  output wire inv_read_start;
  output wire [USER_W-1:0] inv_read_user;
  input wire inv_read_busy;
  input wire inv_last_ok;
  output wire [SH_BUS_W-1:0] sh_bus;
  output wire [Q0_BUS_W-1:0] q0_bus;
  output wire [USERS-1:0] fb;
  output wire sch_ctx_valid;
  output wire [USER_W-1:0] sch_ctx_user;
  output wire sch_ctx_mode;
  output wire [PFD_GAIN_W-1:0] sch_ctx_q0;
  output wire [PFD_VAR_W-1:0] sch_ctx_var;
  output wire [PFD_SHIFT_W-1:0] sch_ctx_sh;
  output wire sch_assign_valid;
  output wire [USER_W-1:0] sch_assign_user;
  output wire sch_assign_lane;
  output wire [BANK_W-1:0] sch_assign_bank;
  output wire sch_assign_mode;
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
  output wire [LANES-1:0] sch_rel_valid;
  output wire [LANES-1:0] sch_rel_send;
  output wire [LANES*PFD_BITS_W-1:0] sch_rel_header;
  input wire dec_bits_idle;
  input wire parity_event;
  input wire [TIMER_W-1:0] ctl_proc_timeout;
  input wire progress;
  output reg sch_dec_drop;
  output reg sch_flush;
  output wire proc_clear;
  output wire busy_proc;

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

  // descriptor fields of the head job
  wire [USERS-1:0] job_users = head_desc[PFD_D_USERS+:USERS];
  wire [PFD_NA-1:0] job_ants = head_desc[PFD_D_ANTS+:PFD_NA];

  reg [2:0] proc_q;
  reg [ITER_W-1:0] iteration_q;
  reg [PFD_NA-1:0] front_left_q;
  reg slot_released_q;
  reg fail_q;
  reg [CODE_W-1:0] fail_code_q;
  reg dropped_q;
  reg [1:0] drain_q;
  reg clear_q;
  reg [FLUSH_W-1:0] flush_count_q;

  // state of the users and of the inverse feed
  wire soft_go;
  wire [USER_W-1:0] soft_user;
  wire soft_idle;
  wire q0_seen;
  wire sh_seen;
  wire [USERS-1:0] next_running;
  wire any_continue;
  wire all_decided;
  wire all_gathered;
  wire [VAR_BUS_W-1:0] var_bus;
  wire [USERS*SHIFT_W-1:0] sv_bus;
  wire [USERS-1:0] crc_ok;
  wire [USERS*ITER_W-1:0] iters;
  wire [PIVOTS_W-1:0] pivots;
  wire feed_done;

  // job start
  wire job_begin = (proc_q == P_IDLE) && head_ready;
  wire job_ok = (head_code == CODE_OK);

  // front transform, the job's antennas one after the other
  wire [1:0] front_ant = lowest_ant(front_left_q);
  wire [PFD_NA-1:0] front_bit = {{(PFD_NA - 1) {1'b0}}, 1'b1} << front_ant;
  wire front_go = (proc_q == P_FRONT) && fft_fwd_idle && soft_idle && !clear_q;
  wire front_end = front_go && (front_left_q == front_bit);

  // iteration end and the barrier before the next pass, a failed job ends with its iteration
  wire iteration_end = (proc_q == P_ITER) && feed_done && !pass_busy && all_decided &&
      (!any_continue || all_gathered || fail_q);
  wire next_pass = iteration_end && any_continue && !fail_q;
  wire job_end = iteration_end && (!any_continue || fail_q);
  assign pass_start = front_end || next_pass;

  // end of the job's pipeline, normally or by a flush
  wire drain_finish = (proc_q == P_DRAIN) && (drain_q == 2'd3) && dec_bits_idle && !clear_q;
  wire flush_start = (proc_q == P_HALT) && (drain_q == 2'd3) && dec_bits_idle;
  wire flush_end = (proc_q == P_FLUSH) && (flush_count_q == FLUSH_LAST);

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
          if (clear_q) begin
            proc_q  <= P_HALT;
            drain_q <= 2'd0;
          end else begin
            if (front_go) begin
              front_left_q <= front_left_q & ~front_bit;
            end
            if (front_end) begin
              proc_q <= P_ITER;
            end
          end
        end
        P_ITER: begin
          if (clear_q) begin
            proc_q  <= P_HALT;
            drain_q <= 2'd0;
          end else begin
            if (next_pass) begin
              iteration_q <= iteration_q + 1'b1;
            end
            if (job_end) begin
              proc_q  <= P_DRAIN;
              drain_q <= 2'd0;
            end
          end
        end
        P_DRAIN: begin
          if (clear_q) begin
            proc_q  <= P_HALT;
            drain_q <= 2'd0;
          end else if (drain_q != 2'd3) begin
            drain_q <= drain_q + 1'b1;
          end else if (dec_bits_idle) begin
            proc_q <= P_DONE;
          end
        end
        P_HALT: begin
          if (drain_q != 2'd3) begin
            drain_q <= drain_q + 1'b1;
          end else if (dec_bits_idle) begin
            proc_q <= P_FLUSH;
          end
        end
        P_FLUSH: begin
          if (flush_end) begin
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
      ((proc_q == P_ITER) && !slot_released_q && ((r_complete & job_ants) == job_ants)) ||
      (flush_end && !slot_released_q);

  // processing watchdog, restarted by every sign of progress. It keeps counting after an abort or a
  // parity error, so that a failed job that is also stuck is flushed.
  wire running = (proc_q == P_FRONT) || (proc_q == P_ITER) || (proc_q == P_DRAIN);
  wire processing = running && !clear_q;
  wire watchdog_expire;

  pfd_watchdog #(
      .COUNT_W(TIMER_W)
  ) u_watchdog (
      .clk    (clk),
      .rst_n  (rst_n),
      .active (processing),
      .restart(progress),
      .limit  (ctl_proc_timeout),
      .expire (watchdog_expire)
  );

  // the first failure of the job in processing decides its code, recorded a cycle after it is seen
  wire fail_parity = parity_event && processing;
  wire fail_abort = head_abort && processing;
  wire fail_event = fail_parity || fail_abort || watchdog_expire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q       <= 1'b0;
      fail_code_q  <= CODE_OK;
      dropped_q    <= 1'b0;
      sch_dec_drop <= 1'b0;
    end else begin
      if (job_begin) begin
        fail_q    <= 1'b0;
        dropped_q <= 1'b0;
      end else begin
        if (fail_event && !fail_q) begin
          fail_q      <= 1'b1;
          fail_code_q <= fail_parity ? CODE_PARITY : fail_abort ? CODE_ABORTED : CODE_WATCHDOG;
        end
        if (fail_q) begin
          dropped_q <= 1'b1;
        end
      end
      sch_dec_drop <= fail_q && !dropped_q;
    end
  end

  // flush after an expiry. The registered expiry holds the job's pipeline in sch at its reset state
  // and masks its inputs until the job retires, and sch_flush follows once no packet is pending.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q       <= 1'b0;
      sch_flush     <= 1'b0;
      flush_count_q <= {FLUSH_W{1'b0}};
    end else begin
      if (watchdog_expire && !drain_finish) begin
        clear_q <= 1'b1;
      end else if ((proc_q == P_DONE) && head_retired) begin
        clear_q <= 1'b0;
      end

      if (flush_start) begin
        sch_flush     <= 1'b1;
        flush_count_q <= {FLUSH_W{1'b0}};
      end else if (flush_end) begin
        sch_flush <= 1'b0;
      end else if (sch_flush) begin
        flush_count_q <= flush_count_q + 1'b1;
      end
    end
  end

  // pass configuration, stable during the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_pass_users <= {USERS{1'b0}};
      sch_pass_ants  <= {PFD_NA{1'b0}};
      sch_pass_n0    <= {PFD_N0_W{1'b0}};
      sch_pass_var   <= {VAR_BUS_W{1'b0}};
      sch_pass_fb    <= {USERS{1'b0}};
      sch_pass_eh    <= {PFD_EH_W{1'b0}};
      sch_pass_s     <= {SHIFT_W{1'b0}};
      sch_pass_sv    <= {(USERS * SHIFT_W) {1'b0}};
    end else if (pass_start) begin
      sch_pass_users <= job_users;
      sch_pass_ants  <= job_ants;
      sch_pass_n0    <= slot_n0[head_eslot*PFD_N0_W+:PFD_N0_W];
      sch_pass_var   <= var_bus;
      sch_pass_fb    <= fb;
      sch_pass_eh    <= slot_eh[head_eslot*PFD_EH_W+:PFD_EH_W];
      sch_pass_s     <= head_shift;
      sch_pass_sv    <= sv_bus;
    end
  end

  // user state, gathers and release decisions
  pfd_sch_iter #(
      .USERS(USERS)
  ) u_iter (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_desc       (head_desc),
      .job_begin       (job_begin),
      .job_active      (proc_q != P_IDLE),
      .job_failed      (fail_q),
      .clear           (clear_q),
      .pass_start      (pass_start),
      .iteration       (iteration_q),
      .fft_fwd_idle    (fft_fwd_idle),
      .soft_go         (soft_go),
      .soft_user       (soft_user),
      .soft_idle       (soft_idle),
      .slv_out_valid   (slv_out_valid),
      .slv_out_clamps  (slv_out_clamps),
      .slv_q0_valid    (slv_q0_valid),
      .slv_q0          (slv_q0),
      .ic_sh_valid     (ic_sh_valid),
      .ic_sh           (ic_sh),
      .q0_seen         (q0_seen),
      .sh_seen         (sh_seen),
      .map_var_valid   (map_var_valid),
      .map_var_user    (map_var_user),
      .map_var         (map_var),
      .map_sv_peak     (map_sv_peak),
      .sch_gather_start(sch_gather_start),
      .sch_gather_user (sch_gather_user),
      .gather_user     (gather_user),
      .ilv_gather_valid(ilv_gather_valid),
      .ilv_gather_last (ilv_gather_last),
      .dec_done_valid  (dec_done_valid),
      .dec_done_user   (dec_done_user),
      .dec_done_crc    (dec_done_crc),
      .sch_rel_valid   (sch_rel_valid),
      .sch_rel_send    (sch_rel_send),
      .sch_rel_header  (sch_rel_header),
      .next_running    (next_running),
      .any_continue    (any_continue),
      .all_decided     (all_decided),
      .all_gathered    (all_gathered),
      .var_bus         (var_bus),
      .sv_bus          (sv_bus),
      .q0_bus          (q0_bus),
      .sh_bus          (sh_bus),
      .fb              (fb),
      .crc_ok          (crc_ok),
      .iters           (iters),
      .pivots          (pivots)
  );

  // contexts, lane assignments and the inverse engine's input
  pfd_sch_feed #(
      .USERS          (USERS),
      .CONTEXT_LATENCY(CONTEXT_LATENCY)
  ) u_feed (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_desc       (head_desc),
      .clear           (clear_q),
      .pass_start      (pass_start),
      .job_end         (job_end),
      .next_running    (next_running),
      .var_bus         (var_bus),
      .q0_bus          (q0_bus),
      .sh_bus          (sh_bus),
      .q0_seen         (q0_seen),
      .sh_seen         (sh_seen),
      .sch_ctx_valid   (sch_ctx_valid),
      .sch_ctx_user    (sch_ctx_user),
      .sch_ctx_mode    (sch_ctx_mode),
      .sch_ctx_q0      (sch_ctx_q0),
      .sch_ctx_var     (sch_ctx_var),
      .sch_ctx_sh      (sch_ctx_sh),
      .sch_assign_valid(sch_assign_valid),
      .sch_assign_user (sch_assign_user),
      .sch_assign_lane (sch_assign_lane),
      .sch_assign_bank (sch_assign_bank),
      .sch_assign_mode (sch_assign_mode),
      .ilv_assign_ready(ilv_assign_ready),
      .inv_stream_user (inv_stream_user),
      .inv_hold        (inv_hold),
      .inv_hold_release(inv_hold_release),
      .inv_read_start  (inv_read_start),
      .inv_read_user   (inv_read_user),
      .inv_read_busy   (inv_read_busy),
      .inv_last_ok     (inv_last_ok),
      .feed_done       (feed_done)
  );

  // forward engine starts
  assign sch_fwd_start = front_go || soft_go;
  assign sch_fwd_src = soft_go;
  assign sch_fwd_slot = head_sslot;
  assign sch_fwd_ant = front_ant;
  assign sch_fwd_shift = soft_go ? sv_bus[soft_user*SHIFT_W+:SHIFT_W] : head_shift;
  assign fwd_push_stream = soft_go ? (FIRST_VBAR_STREAM + {1'b0, soft_user}) : {2'b00, front_ant};
  assign pass_users = job_users;
  assign pass_ants = job_ants;
  assign pass_fb = fb;

  wire finish_run = (proc_q == P_DRAIN) || (proc_q == P_FLUSH);

  assign head_finish = (job_begin && !job_ok) || drain_finish || flush_end;
  assign finish_code = !finish_run ? head_code : fail_q ? fail_code_q :
      ((crc_ok & job_users) == job_users) ? CODE_OK : CODE_CRC;
  assign finish_crc = finish_run ? crc_ok : {USERS{1'b0}};
  assign finish_iters = finish_run ? iters : {(USERS * ITER_W) {1'b0}};
  assign finish_pivots = finish_run ? pivots : {PIVOTS_W{1'b0}};
  assign proc_clear = clear_q;
  assign busy_proc = running || (proc_q == P_HALT) || (proc_q == P_FLUSH);

  wire unused_head = head_valid;

endmodule
