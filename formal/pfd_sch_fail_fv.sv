module pfd_sch_fail_fv (
    input logic clk,
    input logic rst_n,
    input logic est_take,
    input logic est_take_slot,
    input logic est_done,
    input logic [3:0] est_code,
    input logic est_beat,
    input logic [31:0] est_age,
    input logic est_captured,
    input logic [39:0] slot_n0,
    input logic [7:0] slot_eh,
    input logic ctl_job_valid,
    input logic [116:0] ctl_job_desc,
    input logic ctl_abort_valid,
    input logic ctl_abort_all,
    input logic [7:0] ctl_abort_tag,
    input logic [1:0] ctl_rx_timeout,
    input logic [1:0] fft_rx_beat,
    input logic [31:0] fft_rx_age,
    input logic fft_rx_captured,
    input logic fft_rx_done,
    input logic fft_rx_slot,
    input logic [3:0] fft_rx_code,
    input logic [3:0] fft_rx_shift,
    input logic fft_fwd_idle,
    input logic [3:0] r_complete,
    input logic pass_busy,
    input logic slv_out_valid,
    input logic [2:0] slv_out_clamps,
    input logic slv_q0_valid,
    input logic [255:0] slv_q0,
    input logic ic_sh_valid,
    input logic [39:0] ic_sh,
    input logic inv_hold,
    input logic inv_read_busy,
    input logic inv_last_ok,
    input logic ilv_assign_ready,
    input logic [1:0] map_var_valid,
    input logic [5:0] map_var_user,
    input logic [31:0] map_var,
    input logic [31:0] map_sv_peak,
    input logic ilv_gather_valid,
    input logic ilv_gather_last,
    input logic [1:0] dec_done_valid,
    input logic [5:0] dec_done_user,
    input logic [1:0] dec_done_crc,
    input logic dec_bits_idle,
    input logic parity_event,
    input logic [1:0] ctl_proc_timeout,
    input logic progress
);

  `include "pfd_defs.vh"

  localparam int Bound = 4;
  localparam int Taken = PFD_QUEUE_DEPTH;
  localparam int PositionWidth = 2;
  localparam int MaxInvalidAhead = PFD_QUEUE_DEPTH - 4;
  localparam logic [3:0] CodeInvalid = 4'(PFD_ST_INVALID);
  localparam logic [3:0] CodeAborted = 4'(PFD_ST_ABORTED);
  localparam logic [3:0] CodeTimeout = 4'(PFD_ST_TIMEOUT);
  localparam logic [3:0] CodeOk = 4'(PFD_ST_OK);
  localparam logic [3:0] CodeCrc = 4'(PFD_ST_CRC);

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

  // units under proof, connected as in pfd_sch, with the estimates framer cut off
  logic                   est_job_valid;
  logic [PFD_BLOCK_W-1:0] est_job_block;
  logic [            1:0] est_slot_free;
  logic                   est_job_stop;

  logic                   sch_job_take;
  logic                   sch_job_waiting;
  logic                   sch_bind_valid;
  logic                   sch_bind_slot;
  logic [PFD_BLOCK_W-1:0] sch_bind_block;
  logic [     PFD_NA-1:0] sch_bind_mask;
  logic [            7:0] sch_bind_prefix;
  logic                   head_valid;
  logic                   head_ready;
  logic [            3:0] head_code;
  logic [ PFD_DESC_W-1:0] head_desc;
  logic                   head_sslot;
  logic                   head_eslot;
  logic [            3:0] head_shift;
  logic                   head_abort;
  logic                   head_retired;
  logic                   sch_retire_valid;
  logic [            3:0] sch_retire_code;
  logic [     PFD_NU-1:0] sch_retire_crc;
  logic [           31:0] sch_retire_iters;
  logic [           15:0] sch_retire_pivots;
  logic [           31:0] sch_retire_cycles;
  logic                   sch_slot_release;
  logic                   sch_slot_release_slot;
  logic                   busy_rx;
  logic                   head_slot_release;
  logic                   head_finish;
  logic [            3:0] finish_code;
  logic [     PFD_NU-1:0] finish_crc;
  logic [           31:0] finish_iters;
  logic [           15:0] finish_pivots;
  logic                   sch_rx_stop;
  logic                   sch_rx_stop_slot;

  pfd_sch_jobs u_jobs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_job_valid        (ctl_job_valid),
      .ctl_job_desc         (ctl_job_desc),
      .ctl_abort_valid      (ctl_abort_valid),
      .ctl_abort_all        (ctl_abort_all),
      .ctl_abort_tag        (ctl_abort_tag),
      .ctl_rx_timeout       (32'(ctl_rx_timeout)),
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
      .busy_rx              (busy_rx)
  );

  logic                          sch_fwd_start;
  logic                          sch_fwd_src;
  logic                          sch_fwd_slot;
  logic [                   1:0] sch_fwd_ant;
  logic [                   3:0] sch_fwd_shift;
  logic [                   3:0] fwd_push_stream;
  logic                          pass_start;
  logic [            PFD_NU-1:0] pass_users;
  logic [            PFD_NA-1:0] pass_ants;
  logic [            PFD_NU-1:0] pass_fb;
  logic [            PFD_NU-1:0] sch_pass_users;
  logic [            PFD_NA-1:0] sch_pass_ants;
  logic [          PFD_N0_W-1:0] sch_pass_n0;
  logic [     PFD_VAR_BUS_W-1:0] sch_pass_var;
  logic [            PFD_NU-1:0] sch_pass_fb;
  logic [          PFD_EH_W-1:0] sch_pass_eh;
  logic [                   3:0] sch_pass_s;
  logic [          PFD_NU*4-1:0] sch_pass_sv;
  logic [                   2:0] inv_stream_user;
  logic                          inv_hold_release;
  logic                          inv_read_start;
  logic [                   2:0] inv_read_user;
  logic [      PFD_SH_BUS_W-1:0] sh_bus;
  logic [      PFD_Q0_BUS_W-1:0] q0_bus;
  logic [            PFD_NU-1:0] fb;
  logic                          sch_ctx_valid;
  logic [                   2:0] sch_ctx_user;
  logic                          sch_ctx_mode;
  logic [        PFD_GAIN_W-1:0] sch_ctx_q0;
  logic [         PFD_VAR_W-1:0] sch_ctx_var;
  logic [       PFD_SHIFT_W-1:0] sch_ctx_sh;
  logic                          sch_assign_valid;
  logic [                   2:0] sch_assign_user;
  logic                          sch_assign_lane;
  logic [                   3:0] sch_assign_bank;
  logic                          sch_assign_mode;
  logic                          sch_gather_start;
  logic [                   2:0] sch_gather_user;
  logic [                   2:0] gather_user;
  logic [                   1:0] sch_rel_valid;
  logic [                   1:0] sch_rel_send;
  logic [      2*PFD_BITS_W-1:0] sch_rel_header;
  logic                          sch_dec_drop;
  logic                          sch_flush;
  logic                          proc_clear;
  logic                          busy_proc;

  pfd_sch_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .slv_out_valid    (slv_out_valid),
      .slv_out_clamps   (slv_out_clamps),
      .slv_q0_valid     (slv_q0_valid),
      .slv_q0           (slv_q0),
      .ic_sh_valid      (ic_sh_valid),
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
      .ilv_assign_ready (ilv_assign_ready),
      .map_var_valid    (map_var_valid),
      .map_var_user     (map_var_user),
      .map_var          (map_var),
      .map_sv_peak      (map_sv_peak),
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

  // reference lists of the taken jobs and of the bound ones among them, oldest first
  logic [        Taken-1:0] taken_invalid;
  logic [              4:0] taken_count;
  logic [        Bound-1:0] sslot;
  logic [        Bound-1:0] owns;
  logic [        Bound-1:0] eslot;
  logic [        Bound-1:0] est_reported;
  logic [        Bound-1:0] fft_reported;
  logic [        Bound-1:0] released;
  logic [        Bound-1:0] finished;
  logic [              3:0] code           [Bound];
  logic [              2:0] bound_count;
  logic [              7:0] tag            [Bound];
  logic [        Bound-1:0] failed;
  logic [        Bound-1:0] fail_rx;
  logic [        Bound-1:0] fail_timeout;
  logic [        Bound-1:0] stop_sent;
  logic [        Bound-1:0] finish_failed;

  // the estimates framer and pfd_fft serve the oldest bound job they have not reported
  logic [PositionWidth-1:0] est_position;
  logic [PositionWidth-1:0] fft_position;
  logic                     est_any;
  logic                     fft_any;
  logic [              2:0] fft_unreported;
  logic [              2:0] sample_live;

  always @* begin
    est_any = 1'b0;
    fft_any = 1'b0;
    est_position = '0;
    fft_position = '0;
    fft_unreported = '0;
    sample_live = '0;
    for (int position = Bound - 1; position >= 0; position--) begin
      if (3'(position) < bound_count && !est_reported[position]) begin
        est_any = 1'b1;
        est_position = PositionWidth'(position);
      end
      if (3'(position) < bound_count && !fft_reported[position]) begin
        fft_any = 1'b1;
        fft_position = PositionWidth'(position);
      end
    end
    for (int position = 0; position < Bound; position++) begin
      fft_unreported = fft_unreported + 3'(3'(position) < bound_count && !fft_reported[position]);
      sample_live = sample_live + 3'(3'(position) < bound_count && !released[position]);
    end
  end

  // estimate slots owned by live jobs
  logic [1:0] owned;

  always @* begin
    owned = 2'b00;
    for (int position = 0; position < Bound; position++) begin
      if (3'(position) < bound_count && owns[position]) begin
        owned[eslot[position]] = 1'b1;
      end
    end
  end

  // retirement as pfd_sch_jobs decides it, the pulse leaves a cycle later
  logic retire_now;
  logic retire_bound_now;

  assign retire_now = u_jobs.retire;
  assign retire_bound_now = retire_now && !taken_invalid[0];

  // the estimates framer serves the oldest job it has not finished, takes a free slot once for it,
  // and finishes a stopped job at once without a beat. pfd_fft reports only bound jobs. A pass that
  // has ended has read the spectra of every antenna of its job.
  logic first_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_q <= 1'b0;
    end else if (!busy_proc) begin
      first_pass_q <= 1'b0;
    end else if (pass_start) begin
      first_pass_q <= 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      assume (!fft_rx_done || fft_any);
      assume (!est_take || (est_any && !owns[est_position] && est_slot_free[est_take_slot]));
      assume (!est_done || est_any);
      assume (!(est_any && fail_rx[est_position]) || (est_done && !est_take && !est_beat));
      assume (!(busy_proc && !proc_clear && first_pass_q && !pass_busy) ||
          (r_complete & pass_ants) == pass_ants);
    end
  end

  // processing watchdog, cycles without progress while the head job is processed and not flushed
  logic [1:0] dog_limit;
  logic [2:0] dog_count;
  logic [2:0] dog_next;
  logic       dog_expire;
  logic       dog_active;
  logic       flush_q;

  always @* begin
    dog_active = busy_proc && !flush_q;
    if (!dog_active || progress || ctl_proc_timeout == '0 || ctl_proc_timeout != dog_limit) begin
      dog_next = '0;
    end else begin
      dog_next = (dog_count == 3'd4) ? dog_count : dog_count + 1'b1;
    end
    dog_expire = dog_active && ctl_proc_timeout != '0 && dog_next == 3'(ctl_proc_timeout);
  end

  // flush of the head job after an expiry that does not coincide with its normal finish: cycles since
  // the expiry (4 once the pipeline may have drained), whether sch_flush has risen, and its length
  localparam int FlushCycles = PFD_FLUSH_CYCLES;

  logic [2:0] flush_wait_q;
  logic       flush_started_q;
  logic [3:0] flush_cycles_q;
  logic       flush_due_q;
  logic       flush_was_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q         <= 1'b0;
      flush_wait_q    <= '0;
      flush_started_q <= 1'b0;
      flush_cycles_q  <= '0;
      flush_due_q     <= 1'b0;
      flush_was_q     <= 1'b0;
    end else begin
      flush_due_q <= flush_q && !flush_started_q && !sch_flush && flush_wait_q == 3'd4 && dec_bits_idle;
      flush_was_q <= sch_flush;
      if (u_jobs.head_retired) begin
        flush_q         <= 1'b0;
        flush_wait_q    <= '0;
        flush_started_q <= 1'b0;
        flush_cycles_q  <= '0;
      end else begin
        if (dog_expire && !head_finish) begin
          flush_q <= 1'b1;
        end
        if (flush_q && flush_wait_q != 3'd4) begin
          flush_wait_q <= flush_wait_q + 1'b1;
        end
        if (sch_flush) begin
          flush_started_q <= 1'b1;
          flush_cycles_q  <= flush_cycles_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dog_limit <= '0;
      dog_count <= '0;
    end else begin
      dog_limit <= ctl_proc_timeout;
      dog_count <= dog_next;
    end
  end

  // first failure of the processed head job, seen before the cycle that finishes it: a parity error,
  // the abort recorded for the job, or the watchdog, in that order within a cycle
  localparam logic [3:0] CodeParity = 4'(PFD_ST_PARITY);
  localparam logic [3:0] CodeWatchdog = 4'(PFD_ST_WATCHDOG);
  localparam logic [3:0] CodeMalformed = 4'(PFD_ST_MALFORMED);
  localparam logic [3:0] CodeMissing = 4'(PFD_ST_MISSING);

  logic       proc_failed;
  logic [3:0] proc_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_failed <= 1'b0;
      proc_code   <= CodeOk;
    end else if (!busy_proc) begin
      proc_failed <= 1'b0;
    end else if (!proc_failed && (parity_event || failed[0] || dog_expire)) begin
      proc_failed <= 1'b1;
      proc_code   <= parity_event ? CodeParity : failed[0] ? CodeAborted : CodeWatchdog;
    end
  end

  // reception result of the head job, MALFORMED before MISSING, and the code it ends with when it
  // is not processed
  logic [3:0] est_code_seen[Bound];
  logic [3:0] fft_code_seen[Bound];
  logic [3:0] rx_code;
  logic [3:0] unprocessed_code;

  always @* begin
    if (est_code_seen[0] == CodeMalformed || fft_code_seen[0] == CodeMalformed) begin
      rx_code = CodeMalformed;
    end else if (est_code_seen[0] == CodeMissing || fft_code_seen[0] == CodeMissing) begin
      rx_code = CodeMissing;
    end else begin
      rx_code = CodeOk;
    end
    if (fail_rx[0]) begin
      unprocessed_code = fail_timeout[0] ? CodeTimeout : CodeAborted;
    end else if (rx_code != CodeOk) begin
      unprocessed_code = rx_code;
    end else begin
      unprocessed_code = failed[0] ? CodeAborted : CodeOk;
    end
  end

  // pfd_sch_seq finishes and releases only the head job once its blocks are in, and it releases the
  // sample slot once, no later than it finishes the job
  always @* begin
    if (rst_n) begin
      seq_finish_once :
      assert (!head_finish || (bound_count != '0 && head_ready && !finished[0] &&
          (released[0] || head_slot_release)));
      seq_release_once : assert (!head_slot_release || (bound_count != '0 && head_ready && !released[0]));
    end
  end

  // a job that is not processed ends with its first failure, a processed one with the first failure
  // seen while it was processed, else OK or CRC
  always @* begin
    if (rst_n && head_finish) begin
      finish_first_failure :
      assert (busy_proc ? (proc_failed ? finish_code == proc_code :
          (finish_code == CodeOk || finish_code == CodeCrc)) :
          (finish_code == unprocessed_code && unprocessed_code != CodeOk));
    end
  end

  // aborts and input timeouts of the bound jobs, and the stops they send to pfd_fft
  logic [2:0] est_served;
  logic [2:0] fft_served;
  logic [2:0] watch_position;
  logic [2:0] stop_position;
  logic       abort_of_take;

  always @* begin
    watch_position = (est_served <= fft_served) ? est_served : fft_served;
    stop_position = 3'(2'(u_jobs.stop_index - u_jobs.head_q[1:0]));
    abort_of_take = ctl_abort_valid && !ctl_job_desc[PFD_D_INVALID] &&
        (ctl_abort_all || ctl_job_desc[7:0] == ctl_abort_tag);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_invalid <= '0;
      taken_count   <= '0;
      sslot         <= '0;
      owns          <= '0;
      eslot         <= '0;
      est_reported  <= '0;
      fft_reported  <= '0;
      released      <= '0;
      finished      <= '0;
      bound_count   <= '0;
      failed        <= '0;
      fail_rx       <= '0;
      fail_timeout  <= '0;
      stop_sent     <= '0;
      finish_failed <= '0;
      for (int position = 0; position < Bound; position++) begin
        est_code_seen[position] <= CodeOk;
        fft_code_seen[position] <= CodeOk;
      end
    end else begin
      logic [Taken-1:0] invalid_next;
      logic [      4:0] count_next;
      logic [Bound-1:0] sslot_next;
      logic [Bound-1:0] owns_next;
      logic [Bound-1:0] eslot_next;
      logic [Bound-1:0] est_next;
      logic [Bound-1:0] fft_next;
      logic [Bound-1:0] released_next;
      logic [Bound-1:0] finished_next;
      logic [      3:0] code_next     [Bound];
      logic [      2:0] bound_next;
      logic [      7:0] tag_next      [Bound];
      logic [Bound-1:0] failed_next;
      logic [Bound-1:0] fail_rx_next;
      logic [Bound-1:0] timeout_next;
      logic [Bound-1:0] stop_next;
      logic [Bound-1:0] abort_now;
      logic [Bound-1:0] finish_failed_next;
      logic [      3:0] est_seen_next [Bound];
      logic [      3:0] fft_seen_next [Bound];

      invalid_next  = taken_invalid;
      count_next    = taken_count;
      sslot_next    = sslot;
      owns_next     = owns;
      eslot_next    = eslot;
      est_next      = est_reported;
      fft_next      = fft_reported;
      released_next = released;
      finished_next = finished;
      code_next     = code;
      bound_next    = bound_count;
      tag_next      = tag;
      failed_next   = failed;
      fail_rx_next  = fail_rx;
      timeout_next  = fail_timeout;
      stop_next     = stop_sent;
      finish_failed_next = finish_failed;
      est_seen_next = est_code_seen;
      fft_seen_next = fft_code_seen;

      // an abort decides a job still receiving at once, else it is only recorded
      for (int position = 0; position < Bound; position++) begin
        abort_now[position] = ctl_abort_valid && 3'(position) < bound_count && !failed[position] &&
            (ctl_abort_all || tag[position] == ctl_abort_tag);
        if (abort_now[position]) begin
          failed_next[position]  = 1'b1;
          fail_rx_next[position] = !(est_reported[position] && fft_reported[position]);
        end
      end
      if (u_jobs.watch_expire && !abort_now[PositionWidth'(watch_position)]) begin
        failed_next[PositionWidth'(watch_position)]  = 1'b1;
        fail_rx_next[PositionWidth'(watch_position)] = 1'b1;
        timeout_next[PositionWidth'(watch_position)] = 1'b1;
      end
      if (u_jobs.stop_issue) begin
        stop_next[PositionWidth'(stop_position)] = 1'b1;
      end

      if (est_take) begin
        owns_next[est_position]  = 1'b1;
        eslot_next[est_position] = est_take_slot;
      end
      if (est_done) begin
        est_next[est_position] = 1'b1;
        est_seen_next[est_position] = est_code;
      end
      if (fft_rx_done) begin
        fft_next[fft_position] = 1'b1;
        fft_seen_next[fft_position] = fft_rx_code;
      end
      if (head_slot_release) begin
        released_next[0] = 1'b1;
      end
      if (head_finish) begin
        finished_next[0]      = 1'b1;
        code_next[0]          = finish_code;
        finish_failed_next[0] = !busy_proc || proc_failed;
      end

      // retirement takes the oldest taken job, and the oldest bound one with it
      if (retire_now) begin
        invalid_next = invalid_next >> 1;
        count_next   = count_next - 1'b1;
      end
      if (retire_bound_now) begin
        sslot_next    = sslot_next >> 1;
        owns_next     = owns_next >> 1;
        eslot_next    = eslot_next >> 1;
        est_next      = est_next >> 1;
        fft_next      = fft_next >> 1;
        released_next = released_next >> 1;
        finished_next = finished_next >> 1;
        for (int position = 0; position < Bound - 1; position++) begin
          code_next[position] = code_next[position+1];
          tag_next[position]  = tag_next[position+1];
          est_seen_next[position] = est_seen_next[position+1];
          fft_seen_next[position] = fft_seen_next[position+1];
        end
        failed_next  = failed_next >> 1;
        fail_rx_next = fail_rx_next >> 1;
        timeout_next = timeout_next >> 1;
        stop_next    = stop_next >> 1;
        finish_failed_next = finish_failed_next >> 1;
        bound_next   = bound_next - 1'b1;
      end

      if (sch_job_take) begin
        invalid_next[count_next[3:0]] = ctl_job_desc[PFD_D_INVALID];
        count_next = count_next + 1'b1;
        if (!ctl_job_desc[PFD_D_INVALID]) begin
          sslot_next[PositionWidth'(bound_next)]    = u_jobs.take_slot;
          owns_next[PositionWidth'(bound_next)]     = 1'b0;
          est_next[PositionWidth'(bound_next)]      = 1'b0;
          fft_next[PositionWidth'(bound_next)]      = 1'b0;
          released_next[PositionWidth'(bound_next)] = 1'b0;
          finished_next[PositionWidth'(bound_next)] = 1'b0;
          tag_next[PositionWidth'(bound_next)]      = ctl_job_desc[7:0];
          failed_next[PositionWidth'(bound_next)]   = abort_of_take;
          fail_rx_next[PositionWidth'(bound_next)]  = abort_of_take;
          timeout_next[PositionWidth'(bound_next)]  = 1'b0;
          stop_next[PositionWidth'(bound_next)]     = 1'b0;
          finish_failed_next[PositionWidth'(bound_next)] = 1'b0;
          bound_next                                = bound_next + 1'b1;
        end
      end

      taken_invalid <= invalid_next;
      taken_count   <= count_next;
      sslot         <= sslot_next;
      owns          <= owns_next;
      eslot         <= eslot_next;
      est_reported  <= est_next;
      fft_reported  <= fft_next;
      released      <= released_next;
      finished      <= finished_next;
      code          <= code_next;
      bound_count   <= bound_next;
      tag           <= tag_next;
      failed        <= failed_next;
      fail_rx       <= fail_rx_next;
      fail_timeout  <= timeout_next;
      stop_sent     <= stop_next;
      finish_failed <= finish_failed_next;
      est_code_seen <= est_seen_next;
      fft_code_seen <= fft_seen_next;
    end
  end

  // what the pulses of the next cycle must carry
  logic       retire_was;
  logic       retire_was_invalid;
  logic [3:0] retire_was_code;
  logic       release_was;
  logic       release_was_slot;
  logic       release_was_reported;
  logic       bind_was;
  logic       bind_was_slot;
  logic       retire_was_failed;
  logic       retire_was_stopped;
  logic [3:0] retire_was_stop_code;
  logic       stop_was;
  logic       stop_was_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_was  <= 1'b0;
      release_was <= 1'b0;
      bind_was    <= 1'b0;
      stop_was    <= 1'b0;
    end else begin
      retire_was_failed    <= bound_count != '0 && finish_failed[0];
      retire_was_stopped   <= bound_count != '0 && fail_rx[0];
      retire_was_stop_code <= fail_timeout[0] ? CodeTimeout : CodeAborted;
      stop_was             <= u_jobs.stop_issue;
      stop_was_slot        <= sslot[PositionWidth'(stop_position)];
      retire_was           <= retire_now;
      retire_was_invalid   <= taken_invalid[0];
      retire_was_code      <= code[0];
      release_was          <= head_slot_release;
      release_was_slot     <= sslot[0];
      release_was_reported <= fft_reported[0];
      bind_was             <= sch_job_take && !ctl_job_desc[PFD_D_INVALID];
      bind_was_slot        <= u_jobs.take_slot;
    end
  end

  // an estimate slot is owned by at most one live job, and freed exactly when its owner retires
  always @* begin
    if (rst_n) begin
      estimate_slot_free_to_take : assert (!est_take || !owned[est_take_slot]);
      estimate_slot_flags : assert (est_slot_free == ~owned);
      estimate_slot_of_head : assert (!(bound_count != '0 && owns[0]) || head_eslot == eslot[0]);
    end
  end

  // a sample slot is announced with its job, and released once, for that job, after its report
  always @* begin
    if (rst_n) begin
      sample_slot_announced :
      assert (sch_bind_valid == bind_was && (!sch_bind_valid || sch_bind_slot == bind_was_slot));
      sample_slot_release :
      assert (sch_slot_release == release_was &&
          (!sch_slot_release || (sch_slot_release_slot == release_was_slot && release_was_reported)));
      sample_slot_of_head : assert (bound_count == '0 || head_sslot == sslot[0]);
      announce_room : assert (!sch_bind_valid || (fft_unreported <= 3'd2 && sample_live <= 3'd4));
    end
  end

  // every taken job retires once, in take order, an INVALID one as soon as it is the oldest and a
  // bound one in the cycle after it has finished
  always @* begin
    if (rst_n) begin
      retire_of_taken : assert (!retire_now || taken_count != '0);
      retire_after_finish : assert (!retire_bound_now || (bound_count != '0 && finished[0]));
      retire_without_delay :
      assert (retire_now == (taken_count != '0 &&
          (taken_invalid[0] || (bound_count != '0 && finished[0]))));
      retire_pulse :
      assert (sch_retire_valid == retire_was && (!sch_retire_valid ||
          sch_retire_code == (retire_was_invalid ? CodeInvalid : retire_was_code)));
      bound_jobs : assert (head_valid == (bound_count != '0) && bound_count <= 3'(Bound));
    end
  end

  // an aborted or timed-out job retires with that code, and one stopped in reception with zero cycles
  always @* begin
    if (rst_n) begin
      head_abort_flag : assert (head_abort == (bound_count != '0 && failed[0]));
      head_stopped_code :
      assert (!(bound_count != '0 && fail_rx[0]) ||
          head_code == (fail_timeout[0] ? CodeTimeout : CodeAborted));
      head_failed_code : assert (!(bound_count != '0 && failed[0]) || head_code != CodeOk);
      retire_stopped :
      assert (!(sch_retire_valid && !retire_was_invalid && retire_was_stopped) ||
          (sch_retire_code == retire_was_stop_code && sch_retire_cycles == '0));
      retire_failed :
      assert (!(sch_retire_valid && !retire_was_invalid && retire_was_failed) ||
          (sch_retire_code != CodeOk && sch_retire_code != CodeCrc));
    end
  end

  // the input watchdog serves the oldest job that a framer has not reported
  always @* begin
    if (rst_n) begin
      timeout_of_oldest :
      assert (!u_jobs.watch_expire || (ctl_rx_timeout != '0 && watch_position < bound_count &&
          3'(2'(u_jobs.watch_index - u_jobs.head_q[1:0])) == watch_position &&
          !failed[PositionWidth'(watch_position)]));
    end
  end

  // pfd_fft gets one stop for every stopped job that it has not reported, and only for such a job
  always @* begin
    if (rst_n) begin
      stop_of_stopped :
      assert (!u_jobs.stop_issue || (stop_position < bound_count &&
          !fft_reported[PositionWidth'(stop_position)] && fail_rx[PositionWidth'(stop_position)] &&
          !stop_sent[PositionWidth'(stop_position)]));
      stop_of_oldest :
      assert (!(fft_any && fail_rx[fft_position] && !stop_sent[fft_position] && !fft_rx_done) ||
          (u_jobs.stop_issue && stop_position == 3'(fft_position)));
      stop_pulse : assert (sch_rx_stop == stop_was && (!sch_rx_stop || sch_rx_stop_slot == stop_was_slot));
    end
  end

  // induction strengthening, the job rings follow the reference
  logic [4:0] taken_bound;
  logic [1:0] owned_twice;

  always @* begin
    est_served  = est_any ? 3'(est_position) : bound_count;
    fft_served  = fft_any ? 3'(fft_position) : bound_count;
    taken_bound = '0;
    for (int index = 0; index < Taken; index++) begin
      taken_bound = taken_bound + 5'(5'(index) < taken_count && !taken_invalid[index]);
    end
    owned_twice = 2'b00;
    for (int first = 0; first < Bound; first++) begin
      for (int second = first + 1; second < Bound; second++) begin
        if (3'(second) < bound_count && owns[first] && owns[second] &&
            eslot[first] == eslot[second]) begin
          owned_twice[eslot[first]] = 1'b1;
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      rings_in_step :
      assert (3'(u_jobs.tail_q - u_jobs.head_q) == bound_count &&
          3'(u_jobs.est_ptr_q - u_jobs.head_q) == est_served &&
          3'(u_jobs.fft_ptr_q - u_jobs.head_q) == fft_served &&
          5'(u_jobs.order_tail_q - u_jobs.order_head_q) == taken_count &&
          taken_count <= 5'(Taken) && taken_bound == 5'(bound_count));
      finished_in_step :
      assert (u_jobs.finished_q == (bound_count != '0 && finished[0]) &&
          (!u_jobs.finished_q || u_jobs.finished_code_q == code[0]));
      owners_distinct : assert (owned_twice == 2'b00);
      head_done_after_reports :
      assert (bound_count == '0 || !(finished[0] || released[0]) ||
          (est_reported[0] && fft_reported[0]));
      finish_code_in_step :
      assert (bound_count == '0 || !finished[0] ||
          ((!fail_rx[0] || code[0] == (fail_timeout[0] ? CodeTimeout : CodeAborted)) &&
           (!finish_failed[0] || (code[0] != CodeOk && code[0] != CodeCrc))));
    end
  end

  // a flushed job waits until no packet is pending, holds sch_flush for exactly PFD_FLUSH_CYCLES
  // cycles, finishes in the last of them, and is held by the clear from the expiry to its retirement
  always @* begin
    if (rst_n) begin
      flush_of_flushed : assert (!sch_flush || (flush_q && bound_count != '0 && !finished[0]));
      flush_rise : assert ((sch_flush && !flush_started_q) == flush_due_q);
      flush_length :
      assert (flush_cycles_q <= 4'(FlushCycles) && (!sch_flush || flush_cycles_q < 4'(FlushCycles)) &&
          (sch_flush || !flush_was_q || flush_cycles_q == 4'(FlushCycles)));
      flush_finish :
      assert (!flush_q || head_finish == (sch_flush && flush_cycles_q == 4'(FlushCycles - 1)));
      flush_clear : assert (proc_clear == flush_q);
      flush_failed :
      assert (!flush_q || u_jobs.head_retired ||
          (bound_count != '0 && (busy_proc ? proc_failed : finished[0])));
    end
  end

  // the sequencer follows the head job: idle before it begins, processing a job with a clean
  // reception, done from its finish until the cycle after its retirement pulse
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateFront = 3'd1;
  localparam logic [2:0] StateIter = 3'd2;
  localparam logic [2:0] StateDrain = 3'd3;
  localparam logic [2:0] StateDone = 3'd4;
  localparam logic [2:0] StateHalt = 3'd5;
  localparam logic [2:0] StateFlush = 3'd6;

  logic seq_running;

  assign seq_running = u_seq.proc_q == StateFront || u_seq.proc_q == StateIter ||
      u_seq.proc_q == StateDrain;

  logic head_fresh;

  assign head_fresh = bound_count == '0 || (!finished[0] && !released[0]);

  always @* begin
    if (rst_n) begin
      sequencer_in_step :
      assert (u_seq.proc_q <= StateFlush && (!u_jobs.head_retired || u_seq.proc_q == StateDone) &&
          (u_seq.proc_q != StateIdle || head_fresh) &&
          (u_seq.proc_q != StateDone || (u_jobs.head_retired ? head_fresh :
          (bound_count != '0 && finished[0] && released[0]))));
      processing_in_step :
      assert (!busy_proc || (bound_count != '0 && !finished[0] && est_reported[0] && fft_reported[0] &&
          !fail_rx[0] && rx_code == CodeOk && u_seq.slot_released_q == released[0] &&
          (u_seq.proc_q != StateFront || !released[0]) && (u_seq.proc_q != StateDrain || released[0]) &&
          (!seq_running || first_pass_q == (u_seq.proc_q != StateFront)) &&
          u_seq.fail_q == proc_failed &&
          (!proc_failed || u_seq.fail_code_q == proc_code)));
      failure_code_in_step :
      assert (!proc_failed || proc_code == CodeParity || proc_code == CodeAborted ||
          proc_code == CodeWatchdog);
      flush_in_step :
      assert ((flush_q ? (flush_wait_q == '0 ? seq_running && !flush_started_q :
          (u_seq.proc_q == StateHalt || u_seq.proc_q == StateFlush || u_seq.proc_q == StateDone)) :
          u_seq.proc_q != StateHalt && u_seq.proc_q != StateFlush && flush_wait_q == '0 &&
          !flush_started_q && flush_cycles_q == '0) &&
          flush_wait_q <= 3'd4 && sch_flush == (u_seq.proc_q == StateFlush) &&
          (u_seq.proc_q != StateHalt || (!flush_started_q && flush_cycles_q == '0 &&
          u_seq.drain_q == 2'(flush_wait_q - 3'd1))) &&
          flush_started_q == (flush_cycles_q != '0) &&
          (u_seq.proc_q != StateFlush || (flush_wait_q == 3'd4 &&
          flush_cycles_q < 4'(FlushCycles) && 4'(u_seq.flush_count_q) == flush_cycles_q)) &&
          (!(flush_q && u_seq.proc_q == StateDone) || (flush_cycles_q == 4'(FlushCycles) &&
          (u_jobs.head_retired || (bound_count != '0 && finished[0])))) &&
          (!flush_q || u_seq.fail_q));
      watchdog_in_step :
      assert (32'(dog_limit) == u_seq.u_watchdog.limit_q && dog_count <= 3'd4 && (dog_count == 3'd4 ?
          u_seq.u_watchdog.count_q >= 32'd4 : u_seq.u_watchdog.count_q == 32'(dog_count)));
    end
  end

  // INVALID jobs ahead of the head bound job. Records leave in take order, so they retire first, and
  // a job begins no earlier than 2 cycles after the job before it retires.
  logic [4:0] invalid_ahead;

  always @* begin
    logic leading;
    invalid_ahead = '0;
    leading = 1'b1;
    for (int index = 0; index < Taken; index++) begin
      if (5'(index) < taken_count && leading) begin
        if (taken_invalid[index]) invalid_ahead = invalid_ahead + 1'b1;
        else leading = 1'b0;
      end
    end
  end

  always @* begin
    if (rst_n && bound_count != '0) begin
      invalid_ahead_of_begun :
      assert (u_seq.proc_q == StateIdle || (u_seq.proc_q == StateDone && u_jobs.head_retired) ||
          32'(invalid_ahead) <= MaxInvalidAhead);
      invalid_ahead_of_ready :
      assert (u_seq.proc_q != StateIdle || !head_ready || 32'(invalid_ahead) <= MaxInvalidAhead + 1);
      invalid_ahead_of_bound : assert (32'(invalid_ahead) <= MaxInvalidAhead + 2);
    end
  end

  for (genvar position = 0; position < Bound; position++) begin : g_bound
    logic [1:0] index;

    assign index = 2'(u_jobs.head_q + position);

    always @* begin
      if (rst_n && 3'(position) < bound_count) begin
        bound_in_step :
        assert (u_jobs.sslot_q[index] == sslot[position] &&
            u_jobs.eslot_valid_q[index] == owns[position] &&
            (!owns[position] || u_jobs.eslot_q[index] == eslot[position]) &&
            u_jobs.est_done_q[index] == est_reported[position] &&
            u_jobs.fft_done_q[index] == fft_reported[position] &&
            (!est_reported[position] || u_jobs.est_code_q[index] == est_code_seen[position]) &&
            (!fft_reported[position] || u_jobs.fft_code_q[index] == fft_code_seen[position]));
        failures_in_step :
        assert (u_jobs.fail_q[index] == failed[position] && u_jobs.fail_rx_q[index] == fail_rx[position] &&
            u_jobs.fail_timeout_q[index] == fail_timeout[position] &&
            u_jobs.stop_sent_q[index] == stop_sent[position] &&
            u_jobs.desc_q[index][7:0] == tag[position] && (!fail_timeout[position] || fail_rx[position]) &&
            (!fail_rx[position] || failed[position]) && (!stop_sent[position] || fail_rx[position]));
        reports_in_order :
        assert ((3'(position) < est_served) == est_reported[position] &&
            (3'(position) < fft_served) == fft_reported[position] &&
            (!owns[position] || 3'(position) <= est_served) &&
            (position == 0 || !(finished[position] || released[position])));
      end
    end
  end

  for (genvar index = 0; index < Taken; index++) begin : g_taken
    always @* begin
      if (rst_n && 5'(index) < taken_count) begin
        taken_in_step :
        assert (u_jobs.order_invalid_q[4'(u_jobs.order_head_q+index)] == taken_invalid[index]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (retire_bound_now && owns[0] && bound_count == 3'd2);
      cover (est_take && owned != 2'b00);
      cover (retire_now && taken_invalid[0] && bound_count != '0);
      cover (sch_retire_valid && retire_was_stopped && sch_retire_code == CodeAborted);
      cover (sch_retire_valid && retire_was_stopped && sch_retire_code == CodeTimeout);
      cover (sch_retire_valid && retire_was_failed && !retire_was_stopped);
      cover (u_jobs.stop_issue && stop_position != 3'(fft_position));
      cover (busy_proc && proc_failed && proc_code == CodeAborted);
      cover (busy_proc && proc_failed && proc_code == CodeParity && failed[0]);
      cover (busy_proc && proc_failed && proc_code == CodeWatchdog);
      cover (sch_flush && !flush_started_q && proc_code == CodeWatchdog);
      cover (head_finish && flush_q && proc_code == CodeAborted);
      cover (head_finish && flush_q && proc_code == CodeParity);
      cover (sch_retire_valid && retire_was_failed && retire_was_code == CodeWatchdog);
      cover (u_seq.proc_q == StateDone && !u_jobs.head_retired &&
          32'(invalid_ahead) == MaxInvalidAhead);
    end
  end

endmodule
