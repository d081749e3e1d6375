module pfd_sch_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axis_est_tvalid,
    input logic       s_axis_est_tready,
    input logic       ctl_job_valid,
    input logic       sch_job_take,
    input logic       sch_job_waiting,
    input logic       sch_retire_valid,
    input logic       sch_fwd_start,
    input logic       sch_fwd_src,
    input logic       fft_fwd_idle,
    input logic       sch_gather_start,
    input logic       ilv_gather_valid,
    input logic [8:0] ilv_gather_addr,
    input logic       ilv_gather_last,
    input logic       sch_assign_valid,
    input logic       ilv_assign_ready,
    input logic       sch_pass_valid,
    input logic [9:0] sch_pass_pos,
    input logic       sch_pass_first,
    input logic       sch_pass_last,
    input logic       sch_inv_valid,
    input logic       sch_inv_last,
    input logic [4:0] sch_inv_sh,
    input logic       fft_inv_valid,
    input logic [8:0] fft_inv_addr,
    input logic       fft_inv_last,
    input logic       sch_tz_valid,
    input logic       sch_tz_last,
    input logic [1:0] dec_done_valid,
    input logic [1:0] sch_rel_valid,
    input logic [1:0] sch_rel_send,
    input logic       parity_event,
    input logic       sch_busy_proc,
    input logic       sch_ctx_valid,
    input logic       sch_slot_release,
    input logic       sch_bind_valid,
    input logic       proc_clear
);

  int unsigned takes;
  int unsigned retires;
  int unsigned inv_beats;
  int unsigned outputs_pending;
  int unsigned waiting_first;
  int unsigned gathers;
  int unsigned soft_starts;
  int unsigned gathers_done;
  logic [9:0] next_pos;
  logic pass_open;

  // counts and expected pass position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes <= 0;
      retires <= 0;
      inv_beats <= 0;
      outputs_pending <= 0;
      waiting_first <= 0;
      gathers <= 0;
      soft_starts <= 0;
      gathers_done <= 0;
      next_pos <= '0;
      pass_open <= 1'b0;
    end else if (proc_clear) begin
      // a flushed job leaves nothing in flight
      takes <= takes + sch_job_take;
      retires <= retires + sch_retire_valid;
      inv_beats <= 0;
      outputs_pending <= 0;
      waiting_first <= 0;
      gathers <= 0;
      soft_starts <= 0;
      gathers_done <= 0;
      next_pos <= '0;
      pass_open <= 1'b0;
    end else begin
      takes <= takes + sch_job_take;
      gathers <= gathers + sch_gather_start;
      soft_starts <= soft_starts + (sch_fwd_start && sch_fwd_src);
      gathers_done <= gathers_done + (ilv_gather_valid && ilv_gather_last);
      retires <= retires + sch_retire_valid;
      if (sch_inv_valid) begin
        inv_beats <= sch_inv_last ? 0 : inv_beats + 1;
      end
      outputs_pending <= outputs_pending + (sch_inv_valid && sch_inv_last) - (fft_inv_valid && fft_inv_last);
      waiting_first <= waiting_first + (sch_inv_valid && sch_inv_last) - (fft_inv_valid && fft_inv_addr == 9'd0);
      if (sch_pass_valid) begin
        next_pos  <= sch_pass_pos + 1'b1;
        pass_open <= !sch_pass_last;
      end
    end
  end

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  // reset
  ready_low_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !s_axis_est_tready)
  else $error("%m: estimates port ready in reset");

  known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axis_est_tready,
        sch_job_take,
        sch_retire_valid,
        sch_fwd_start,
        sch_gather_start,
        sch_assign_valid,
        sch_pass_valid,
        sch_inv_valid,
        sch_tz_valid,
        sch_rel_valid,
        sch_ctx_valid,
        sch_slot_release,
        sch_bind_valid
      }
  ))
  else $error("%m: unknown control output");

  // handshakes with the neighbours
  take_only_presented :
  assert property (@(posedge clk) disable iff (!rst_n) sch_job_take |-> ctl_job_valid)
  else $error("%m: job taken while none is presented");

  waiting_follows_presented :
  assert property (@(posedge clk) disable iff (!rst_n) sch_job_waiting == $past(ctl_job_valid))
  else $error("%m: sch_job_waiting differs from the presented job of the previous cycle");

  retire_only_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sch_retire_valid |-> retires < takes)
  else $error("%m: more retirements than taken jobs");

  start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sch_fwd_start |-> fft_fwd_idle)
  else $error("%m: forward start while the engine is busy");

  // pfd_ilv holds one gather besides the running one
  gathers_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) sch_gather_start |-> gathers - gathers_done < 2)
  else $error("%m: a third gather handed to pfd_ilv");

  soft_start_for_gather :
  assert property (@(posedge clk) disable iff (!rst_n) sch_fwd_start && sch_fwd_src |-> soft_starts < gathers)
  else $error("%m: soft-symbol transform without a gather");

  soft_start_before_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      ilv_gather_valid && ilv_gather_addr == 9'd0 |-> soft_starts > gathers_done)
  else $error("%m: gather beats before the forward engine was started");

  assign_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sch_assign_valid |-> ilv_assign_ready)
  else $error("%m: assignment while the lane has no free buffer");

  decision_follows_decode :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rel_valid == $past(dec_done_valid))
  else $error("%m: release decision not one cycle after the decode");

  // parity error of the processing job, cleared between jobs
  logic job_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_parity_q <= 1'b0;
    end else if (!sch_busy_proc) begin
      job_parity_q <= 1'b0;
    end else if (parity_event) begin
      job_parity_q <= 1'b1;
    end
  end

  // a decision is made in the cycle of dec_done_valid, one cycle before it leaves
  no_send_after_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(job_parity_q) |-> (sch_rel_valid & sch_rel_send) == 2'b00)
  else $error("%m: packet released after the job's parity error");

  dropped_after_parity :
  cover property (@(posedge clk) disable iff (!rst_n) $past(job_parity_q) && sch_rel_valid != 2'b00);

  // pass beats
  pass_rate :
  assert property (@(posedge clk) disable iff (!rst_n) sch_pass_valid |=> !sch_pass_valid)
  else $error("%m: pass beats closer than 2 cycles");

  pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_valid |-> (pass_open ? sch_pass_pos == next_pos : sch_pass_pos == 10'd0))
  else $error("%m: pass position %0d out of order", sch_pass_pos);

  pass_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pass_valid |-> sch_pass_first == (sch_pass_pos == 10'd0) && sch_pass_last == (sch_pass_pos == 10'd1023))
  else $error("%m: pass first or last flag wrong at %0d", sch_pass_pos);

  // inverse input and time pass
  inverse_last_at_511 :
  assert property (@(posedge clk) disable iff (!rst_n) sch_inv_valid |-> sch_inv_last == (inv_beats == 511))
  else $error("%m: inverse last flag at beat %0d", inv_beats);

  // the engine samples the shift before the first output beat of the transform
  inverse_two_outputs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) outputs_pending <= 2)
  else $error("%m: more than two inverse transforms pending");

  inverse_last_after_first_output :
  assert property (@(posedge clk) disable iff (!rst_n) sch_inv_valid && sch_inv_last |-> waiting_first == 0)
  else $error("%m: a last inverse beat before the previous transform's first output");

  inverse_shift_held :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_first != 0 |=> $stable(sch_inv_sh))
  else $error("%m: inverse shift changed before the engine took it");

  tz_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sch_tz_last |-> sch_tz_valid)
  else $error("%m: time-pass last without a beat");

endmodule

module pfd_sch_spectra_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fft_fwd_valid,
    input logic [ 8:0] fft_fwd_addr,
    input logic        pend_valid_q,
    input logic [ 3:0] pend_stream_q,
    input logic [ 7:0] pend_word_q,
    input logic        write_now,
    input logic        fwd_push,
    input logic [ 3:0] fwd_push_stream,
    input logic        fwd_queue_ready,
    input logic        fwd_queue_valid,
    input logic        pass_word_read,
    input logic [ 7:0] pass_word,
    input logic [11:0] needed,
    input logic        new_word,
    input logic        guard_ok,
    input logic        pass_gap_q,
    input logic        pass_start,
    input logic        pass_busy_q
);

  localparam int Streams = 12;
  localparam int Words = 256;

  // words written by the latest transform of each stream
  logic [Words-1:0] written[Streams];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) written[stream] <= '0;
    end else begin
      if (write_now) written[pend_stream_q][pend_word_q] <= 1'b1;
      if (fwd_push) written[fwd_push_stream] <= '0;
    end
  end

  // the pass stays behind the forward engine's writes
  logic [Streams-1:0] unwritten;

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      unwritten[stream] = needed[stream] && !written[stream][pass_word];
    end
  end

  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_word_read |-> unwritten == '0)
  else $error("%m: pass read word %0d of streams %b before it was written", pass_word, unwritten);

  // the writer fills a word every 2 cycles and the pass reads one every 8, so the pass can only wait
  // for the first word of a transform
  wire pass_waits = pass_busy_q && !pass_gap_q && new_word && !guard_ok;

  pass_waits_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) pass_waits |-> pass_word == '0)
  else $error("%m: pass waits for word %0d of streams %b", pass_word, unwritten);

  pass_waits_for_writer :
  cover property (@(posedge clk) disable iff (!rst_n) pass_waits);

  pending_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_fwd_valid && fft_fwd_addr[0] |-> !pend_valid_q || write_now)
  else $error("%m: forward word overwritten before it was written");

  queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_push |-> fwd_queue_ready)
  else $error("%m: forward destination queue full");

  output_has_destination :
  assert property (@(posedge clk) disable iff (!rst_n) fft_fwd_valid |-> fwd_queue_valid)
  else $error("%m: forward output without a started transform");

  pass_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !pass_busy_q)
  else $error("%m: pass started while one is running");

endmodule

module pfd_sch_ybuf_checker (
    input logic clk,
    input logic rst_n,
    input logic y_write,
    input logic read_issue,
    input logic inv_hold_release,
    input logic hold_q,
    input logic inv_read_start,
    input logic read_busy_q
);

  y_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(y_write && read_issue))
  else $error("%m: Y written and read in one cycle");

  release_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) inv_hold_release |-> hold_q)
  else $error("%m: release of a last beat that is not held");

  read_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) inv_read_start |-> !read_busy_q)
  else $error("%m: Y read started while one is running");

endmodule

module pfd_sch_soft_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       gather_write,
    input logic       tz_read,
    input logic [2:0] gather_user,
    input logic [2:0] out_user
);

  soft_users_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(gather_write && tz_read && gather_user == out_user))
  else $error("%m: gather and bias on the same user's soft symbols");

endmodule

module pfd_sch_jobs_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       est_take,
    input logic       est_take_slot,
    input logic [1:0] eslot_free_q,
    input logic       est_done,
    input logic       est_job_valid,
    input logic       fft_rx_done,
    input logic       fft_rx_slot,
    input logic [2:0] fft_ptr_q,
    input logic [2:0] tail_q,
    input logic [3:0] sslot_q,
    input logic [2:0] rx_pending,
    input logic       bind_job,
    input logic       take_slot,
    input logic       head_slot_release,
    input logic       ring_empty
);

  est_slot_owned_once :
  assert property (@(posedge clk) disable iff (!rst_n) est_take |-> eslot_free_q[est_take_slot])
  else $error("%m: estimate slot taken twice");

  est_result_for_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) est_done |-> est_job_valid)
  else $error("%m: estimates result without a job");

  rx_for_announced_job :
  assert property (@(posedge clk) disable iff (!rst_n) fft_rx_done |-> fft_ptr_q != tail_q)
  else $error("%m: reception result without an announced job");

  rx_slot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fft_rx_done |-> fft_rx_slot == sslot_q[fft_ptr_q[1:0]])
  else $error("%m: reception result for another slot");

  two_jobs_announced :
  assert property (@(posedge clk) disable iff (!rst_n) bind_job |-> rx_pending < 2)
  else $error("%m: a third job announced to the sample framers");

  release_owned_slot :
  assert property (@(posedge clk) disable iff (!rst_n) head_slot_release |-> !ring_empty)
  else $error("%m: sample slot released without a job");

endmodule

module pfd_sch_estfrm_checker (
    input logic clk,
    input logic rst_n,
    input logic s_axis_est_tvalid,
    input logic s_axis_est_tready,
    input logic write,
    input logic slot_q,
    input logic rd_en,
    input logic rd_slot,
    input logic [1:0] age_held,
    input logic skid_main,
    input logic skid_second,
    input logic ctl_enable,
    input logic job_valid,
    input logic job_waiting,
    input logic in_valid,
    input logic in_ready,
    input logic start_beat,
    input logic capture_q
);

  // a stalled beat stays until it is taken
  logic stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= s_axis_est_tvalid && !s_axis_est_tready;
    end
  end

  source_holds :
  assume property (@(posedge clk) disable iff (!rst_n) stalled_q |-> s_axis_est_tvalid);

  // the ages of the port's beats follow the skid buffer's own contents
  ages_follow_skid :
  assert property (@(posedge clk) disable iff (!rst_n) age_held == 2'(skid_main) + 2'(skid_second))
  else $error("%m: %0d beat ages kept for %0d beats held", age_held, skid_main + skid_second);

  slot_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(write && rd_en && (slot_q == rd_slot)))
  else $error("%m: estimate slot written and read in one cycle");

  // with no job to serve, a start beat waits exactly while a pushed job has not been taken
  start_held_for_waiting_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_enable && in_valid && start_beat && !capture_q && !job_valid |-> in_ready == !job_waiting)
  else $error("%m: start beat with no job: ready %0d while a job waits %0d", in_ready, job_waiting);

  held_for_waiting_job_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl_enable && in_valid && start_beat && !capture_q && !job_valid && job_waiting);

endmodule

bind pfd_sch pfd_sch_checker u_sch_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_est_tvalid(s_axis_est_tvalid),
    .s_axis_est_tready(s_axis_est_tready),
    .ctl_job_valid    (ctl_job_valid),
    .sch_job_take     (sch_job_take),
    .sch_job_waiting  (sch_job_waiting),
    .sch_retire_valid (sch_retire_valid),
    .sch_fwd_start    (sch_fwd_start),
    .sch_fwd_src      (sch_fwd_src),
    .fft_fwd_idle     (fft_fwd_idle),
    .sch_gather_start (sch_gather_start),
    .ilv_gather_valid (gather_valid),
    .ilv_gather_addr  (ilv_gather_addr),
    .ilv_gather_last  (ilv_gather_last),
    .sch_assign_valid (sch_assign_valid),
    .ilv_assign_ready (assign_ready),
    .sch_pass_valid   (sch_pass_valid),
    .sch_pass_pos     (sch_pass_pos),
    .sch_pass_first   (sch_pass_first),
    .sch_pass_last    (sch_pass_last),
    .sch_inv_valid    (sch_inv_valid),
    .sch_inv_last     (sch_inv_last),
    .sch_inv_sh       (sch_inv_sh),
    .fft_inv_valid    (inv_valid),
    .fft_inv_addr     (fft_inv_addr),
    .fft_inv_last     (fft_inv_last),
    .sch_tz_valid     (sch_tz_valid),
    .sch_tz_last      (sch_tz_last),
    .dec_done_valid   (done_valid),
    .sch_rel_valid    (sch_rel_valid),
    .sch_rel_send     (sch_rel_send),
    .parity_event     (parity_event),
    .sch_busy_proc    (sch_busy_proc),
    .sch_ctx_valid    (sch_ctx_valid),
    .sch_slot_release (sch_slot_release),
    .sch_bind_valid   (sch_bind_valid),
    .proc_clear       (proc_clear)
);

bind pfd_sch_spectra pfd_sch_spectra_checker u_spectra_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fft_fwd_valid  (fft_fwd_valid),
    .fft_fwd_addr   (fft_fwd_addr),
    .pend_valid_q   (pend_valid_q),
    .pend_stream_q  (pend_stream_q),
    .pend_word_q    (pend_word_q),
    .write_now      (write_now),
    .fwd_push       (fwd_push),
    .fwd_push_stream(fwd_push_stream),
    .fwd_queue_ready(fwd_queue_ready),
    .fwd_queue_valid(fwd_queue_valid),
    .pass_word_read (pass_word_read),
    .pass_word      (pass_word),
    .needed         (needed),
    .new_word       (new_word),
    .guard_ok       (guard_ok),
    .pass_gap_q     (pass_gap_q),
    .pass_start     (pass_start),
    .pass_busy_q    (pass_busy_q)
);

bind pfd_sch_ybuf pfd_sch_ybuf_checker u_ybuf_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .y_write         (y_write),
    .read_issue      (read_issue),
    .inv_hold_release(inv_hold_release),
    .hold_q          (hold_q),
    .inv_read_start  (inv_read_start),
    .read_busy_q     (read_busy_q)
);

bind pfd_sch_soft pfd_sch_soft_checker u_soft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .gather_write(gather_write),
    .tz_read     (tz_read),
    .gather_user (gather_user),
    .out_user    (out_user)
);

bind pfd_sch_jobs pfd_sch_jobs_checker u_jobs_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .est_take         (est_take),
    .est_take_slot    (est_take_slot),
    .eslot_free_q     (eslot_free_q),
    .est_done         (est_done),
    .est_job_valid    (est_job_valid),
    .fft_rx_done      (fft_rx_done),
    .fft_rx_slot      (fft_rx_slot),
    .fft_ptr_q        (fft_ptr_q),
    .tail_q           (tail_q),
    .sslot_q          (sslot_q),
    .rx_pending       (rx_pending),
    .bind_job         (bind_job),
    .take_slot        (take_slot),
    .head_slot_release(head_slot_release),
    .ring_empty       (ring_empty)
);

bind pfd_sch_estfrm pfd_sch_estfrm_checker u_estfrm_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_est_tvalid(s_axis_est_tvalid),
    .s_axis_est_tready(s_axis_est_tready),
    .write            (write),
    .slot_q           (slot_q),
    .rd_en            (rd_en),
    .rd_slot          (rd_slot),
    .age_held         (u_skid_age.held_q),
    .skid_main        (u_skid.main_valid_q),
    .skid_second      (u_skid.skid_valid_q),
    .ctl_enable       (ctl_enable),
    .job_valid        (job_valid),
    .job_waiting      (job_waiting),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .start_beat       (start_beat),
    .capture_q        (capture_q)
);

// abort, watchdogs and failures of the processed job

module pfd_sch_abort_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_abort_valid,
    input logic        ctl_abort_all,
    input logic [ 7:0] ctl_abort_tag,
    input logic [31:0] ctl_rx_timeout,
    input logic [31:0] ctl_proc_timeout,
    input logic        sch_bind_valid,
    input logic        sch_bind_slot,
    input logic        fft_rx_done,
    input logic        fft_rx_slot,
    input logic        sch_rx_stop,
    input logic        sch_rx_stop_slot,
    input logic        sch_dec_drop,
    input logic [ 1:0] sch_rel_valid,
    input logic [ 1:0] sch_rel_send,
    input logic        sch_gather_start,
    input logic        sch_retire_valid,
    input logic [ 3:0] sch_retire_code,
    input logic [ 7:0] sch_retire_crc,
    input logic [31:0] sch_retire_iters,
    input logic [15:0] sch_retire_pivots,
    input logic [31:0] sch_retire_cycles,
    input logic        retire_bound,
    input logic        head_fail_rx,
    input logic        watch_expire,
    input logic        est_stop,
    input logic        est_ready,
    input logic        est_done,
    input logic        est_take,
    input logic [ 2:0] proc_state,
    input logic [ 7:0] head_tag,
    input logic        pass_start,
    input logic        front_end,
    input logic        job_begin,
    input logic        head_abort,
    input logic        head_finish,
    input logic [ 3:0] finish_code,
    input logic        fail_q,
    input logic [ 3:0] fail_code_q,
    input logic        watchdog_expire
);

  localparam logic [3:0] CodeAborted = 4'd3;
  localparam logic [3:0] CodeTimeout = 4'd6;
  localparam logic [3:0] CodeWatchdog = 4'd7;
  localparam logic [2:0] StateIter = 3'd2;

  // announced jobs per sample slot that pfd_fft has not reported, and whether each got a stop
  logic [1:0] unreported_q;
  logic [1:0] stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreported_q <= 2'b00;
      stopped_q    <= 2'b00;
    end else begin
      if (fft_rx_done) unreported_q[fft_rx_slot] <= 1'b0;
      if (sch_rx_stop) stopped_q[sch_rx_stop_slot] <= 1'b1;
      if (sch_bind_valid) begin
        unreported_q[sch_bind_slot] <= 1'b1;
        stopped_q[sch_bind_slot]    <= 1'b0;
      end
    end
  end

  stop_names_unreported_job :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rx_stop |-> unreported_q[sch_rx_stop_slot])
  else $error("%m: stop for slot %0d, which holds no announced unreported job", $sampled(sch_rx_stop_slot));

  stop_once_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rx_stop |-> !stopped_q[sch_rx_stop_slot])
  else $error("%m: second stop for the job of slot %0d", $sampled(sch_rx_stop_slot));

  stop_not_with_announcement :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_rx_stop && sch_bind_valid |-> sch_rx_stop_slot != sch_bind_slot)
  else $error("%m: stop in the cycle of the job's announcement");

  // the estimates framer finishes a stopped job without taking a beat
  estimates_stop_finishes :
  assert property (@(posedge clk) disable iff (!rst_n) est_stop |-> est_done && !est_take && !est_ready)
  else $error("%m: estimates framer took a beat for a stopped job");

  // a job stopped in reception retires ABORTED or TIMEOUT with every field zero
  stopped_job_record :
  assert property (@(posedge clk) disable iff (!rst_n) retire_bound && head_fail_rx |=>
      sch_retire_valid && (sch_retire_code == CodeAborted || sch_retire_code == CodeTimeout) &&
      sch_retire_cycles == '0 && sch_retire_crc == '0 && sch_retire_iters == '0 && sch_retire_pivots == '0)
  else $error("%m: record of a job stopped in reception is code %0d, cycles %0d", $sampled(sch_retire_code),
              $sampled(sch_retire_cycles));

  timeout_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sch_retire_valid && sch_retire_code == CodeTimeout |->
      sch_retire_cycles == '0 && sch_retire_crc == '0 && sch_retire_iters == '0 && sch_retire_pivots == '0)
  else $error("%m: TIMEOUT record with fields that are not zero");

  input_watchdog_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) watch_expire |-> ctl_rx_timeout != '0)
  else $error("%m: input watchdog expired while disabled");

  // an aborted job that waits at the head retires without being processed
  aborted_not_processed :
  assert property (@(posedge clk) disable iff (!rst_n) job_begin && head_abort |->
      head_finish && finish_code != 4'd0 && finish_code != 4'd1)
  else $error("%m: aborted job began processing");

  // an abort of the job in its iterations is recorded two cycles later
  abort_reaches_processing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_abort_valid && proc_state == StateIter && (ctl_abort_all || ctl_abort_tag == head_tag) |->
      ##2 fail_q)
  else $error("%m: abort of the processed job not recorded");

  processing_watchdog_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) watchdog_expire |-> ctl_proc_timeout != '0)
  else $error("%m: processing watchdog expired while disabled");

  watchdog_code :
  assert property (@(posedge clk) disable iff (!rst_n) watchdog_expire && !fail_q |=> fail_q &&
      (fail_code_q == CodeWatchdog || fail_code_q == CodeAborted || fail_code_q == 4'd8))
  else $error("%m: watchdog expiry not recorded");

  // after the failure record no packet, gather or later pass, and exactly one drop pulse
  no_send_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n) $past(fail_q) |-> (sch_rel_valid & sch_rel_send) == 2'b00)
  else $error("%m: packet released after the job's failure");

  no_gather_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n) fail_q |-> !sch_gather_start)
  else $error("%m: gather handed out after the job's failure");

  only_first_pass_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start && fail_q |-> front_end)
  else $error("%m: a further pass started after the job's failure");

  drop_follows_failure :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fail_q) |=> sch_dec_drop)
  else $error("%m: no drop pulse after the job's failure");

  drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) sch_dec_drop |-> $past(fail_q) && !$past(sch_dec_drop))
  else $error("%m: drop pulse without a failure or twice");

  abort_in_reception : cover property (@(posedge clk) disable iff (!rst_n) retire_bound && head_fail_rx);
  abort_in_processing : cover property (@(posedge clk) disable iff (!rst_n) $rose(fail_q) && fail_code_q == CodeAborted);
  stop_sent : cover property (@(posedge clk) disable iff (!rst_n) sch_rx_stop);

endmodule

bind pfd_sch pfd_sch_abort_checker u_abort_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_abort_valid  (ctl_abort_valid),
    .ctl_abort_all    (ctl_abort_all),
    .ctl_abort_tag    (ctl_abort_tag),
    .ctl_rx_timeout   (ctl_rx_timeout),
    .ctl_proc_timeout (ctl_proc_timeout),
    .sch_bind_valid   (sch_bind_valid),
    .sch_bind_slot    (sch_bind_slot),
    .fft_rx_done      (fft_rx_done),
    .fft_rx_slot      (fft_rx_slot),
    .sch_rx_stop      (sch_rx_stop),
    .sch_rx_stop_slot (sch_rx_stop_slot),
    .sch_dec_drop     (sch_dec_drop),
    .sch_rel_valid    (sch_rel_valid),
    .sch_rel_send     (sch_rel_send),
    .sch_gather_start (sch_gather_start),
    .sch_retire_valid (sch_retire_valid),
    .sch_retire_code  (sch_retire_code),
    .sch_retire_crc   (sch_retire_crc),
    .sch_retire_iters (sch_retire_iters),
    .sch_retire_pivots(sch_retire_pivots),
    .sch_retire_cycles(sch_retire_cycles),
    .retire_bound     (u_jobs.retire_bound),
    .head_fail_rx     (u_jobs.head_fail_rx),
    .watch_expire     (u_jobs.watch_expire),
    .est_stop         (u_estfrm.stop),
    .est_ready        (u_estfrm.in_ready),
    .est_done         (u_estfrm.est_done),
    .est_take         (u_estfrm.est_take),
    .proc_state       (u_seq.proc_q),
    .head_tag         (head_desc[7:0]),
    .pass_start       (u_seq.pass_start),
    .front_end        (u_seq.front_end),
    .job_begin        (u_seq.job_begin),
    .head_abort       (head_abort),
    .head_finish      (head_finish),
    .finish_code      (finish_code),
    .fail_q           (u_seq.fail_q),
    .fail_code_q      (u_seq.fail_code_q),
    .watchdog_expire  (u_seq.watchdog_expire)
);

// the forward engine and the pass as pfd_sch_spectra sees them, which its mutant proof assumes
module pfd_sch_spectra_env_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fwd_push,
    input logic [ 3:0] fwd_push_stream,
    input logic        fft_fwd_valid,
    input logic [ 8:0] fft_fwd_addr,
    input logic        fft_fwd_last,
    input logic [ 3:0] fwd_stream,
    input logic        fwd_queue_valid,
    input logic        clear,
    input logic        pend_valid_q,
    input logic [ 3:0] pend_stream_q,
    input logic        pass_start,
    input logic [ 3:0] pass_ants,
    input logic [ 7:0] pass_fb,
    input logic        pass_busy_q,
    input logic [11:0] needed
);

  localparam int Streams = 12;

  // transforms started and not yet out, the one coming out, and the streams with one in flight
  logic [2:0] waiting;
  logic running;
  logic [8:0] next_beat;
  logic [3:0] latest_stream_q;
  logic [Streams-1:0] started;

  // a flush drops the transform coming out and pops one waiting transform a cycle
  wire clear_pop = clear && fwd_queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= '0;
      running <= 1'b0;
      next_beat <= '0;
      latest_stream_q <= '0;
      started <= '0;
    end else begin
      waiting <= waiting + 3'(fwd_push) - 3'(fft_fwd_valid && !running) - 3'(clear_pop && !running);
      if (clear) begin
        running   <= 1'b0;
        next_beat <= '0;
      end else if (fft_fwd_valid) begin
        running   <= fft_fwd_addr != 9'd511;
        next_beat <= fft_fwd_addr + 1'b1;
      end
      if (fwd_push) latest_stream_q <= fwd_push_stream;
      if ((fft_fwd_valid && fft_fwd_last) || clear_pop) started[fwd_stream] <= 1'b0;
      if (fwd_push) started[fwd_push_stream] <= 1'b1;
    end
  end

  no_transform_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !fwd_push && !fft_fwd_valid && !pass_start)
  else $error("%m: forward transform, output beat or pass during a flush");

  wire [3:0] latest_stream = fwd_push ? fwd_push_stream : latest_stream_q;
  wire [Streams-1:0] start_reads = {pass_fb, pass_ants};

  fwd_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) running && !clear |-> fft_fwd_valid && fft_fwd_addr == next_beat)
  else $error("%m: forward output paused or out of order within a transform");

  fwd_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fft_fwd_valid && !running |-> fft_fwd_addr == 9'd0 && waiting != 0)
  else $error("%m: forward output begins at beat %0d or without a started transform", fft_fwd_addr);

  // fft_fwd_last counts only with fft_fwd_valid, which a flush masks
  fwd_last_at_511 :
  assert property (@(posedge clk) disable iff (!rst_n) fft_fwd_valid |-> fft_fwd_last == (fft_fwd_addr == 9'd511))
  else $error("%m: forward last flag at beat %0d", fft_fwd_addr);

  push_stream_exists :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_push |-> fwd_push_stream < 4'(Streams))
  else $error("%m: forward transform for stream %0d", fwd_push_stream);

  push_after_previous_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_push |-> !started[fwd_push_stream] && !(pend_valid_q && pend_stream_q == fwd_push_stream))
  else $error("%m: second transform for stream %0d before the first is in its buffer", fwd_push_stream);

  pass_start_before_last_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start |-> (waiting != 0 || fwd_push) && start_reads[latest_stream])
  else $error("%m: pass started after the output of its last transform began");

  push_not_for_running_pass :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_push && pass_busy_q |-> !needed[fwd_push_stream])
  else $error("%m: transform for stream %0d while the pass reads it", fwd_push_stream);

endmodule

// decode results and gains as pfd_sch_seq sees them, which its mutant proofs assume
module pfd_sch_seq_env_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] dec_done_valid,
    input logic       busy_proc,
    input logic       slv_q0_valid,
    input logic       pass_start,
    input logic       time_pass_take
);

  logic gains_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gains_taken <= 1'b0;
    end else if (slv_q0_valid && !pass_start) begin
      gains_taken <= 1'b1;
    end
  end

  decode_while_processing :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done_valid != 2'b00 |-> busy_proc)
  else $error("%m: decode result while no job is processed");

  decode_after_gains :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done_valid != 2'b00 |-> gains_taken)
  else $error("%m: decode result before any gains since reset");

  time_pass_after_gains :
  assert property (@(posedge clk) disable iff (!rst_n) time_pass_take |-> gains_taken)
  else $error("%m: time pass took gains before any came since reset");

endmodule

bind pfd_sch_spectra pfd_sch_spectra_env_checker u_spectra_env_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fwd_push       (fwd_push),
    .fwd_push_stream(fwd_push_stream),
    .fft_fwd_valid  (fft_fwd_valid),
    .fft_fwd_addr   (fft_fwd_addr),
    .fft_fwd_last   (fft_fwd_last),
    .fwd_stream     (fwd_stream),
    .fwd_queue_valid(fwd_queue_valid),
    .clear          (clear),
    .pend_valid_q   (pend_valid_q),
    .pend_stream_q  (pend_stream_q),
    .pass_start     (pass_start),
    .pass_ants      (pass_ants),
    .pass_fb        (pass_fb),
    .pass_busy_q    (pass_busy_q),
    .needed         (needed)
);

bind pfd_sch pfd_sch_seq_env_checker u_seq_env_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .dec_done_valid(done_valid),
    .busy_proc     (sch_busy_proc),
    .slv_q0_valid  (q0_valid),
    .pass_start    (pass_start),
    .time_pass_take(u_buf.u_soft.tz_s1)
);

// flush of a job stopped by the processing watchdog
module pfd_sch_flush_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       watchdog_expire,
    input logic       proc_clear,
    input logic       sch_flush,
    input logic       dec_bits_idle,
    input logic       retire_bound,
    input logic       sch_retire_valid,
    input logic [3:0] sch_retire_code,
    input logic       sch_fwd_start,
    input logic       pass_start,
    input logic       sch_gather_start,
    input logic       sch_assign_valid,
    input logic       inv_read_start,
    input logic       inv_hold_release,
    input logic       sch_pass_valid,
    input logic       sch_inv_valid,
    input logic       sch_tz_valid,
    input logic       sch_ctx_valid,
    input logic [1:0] sch_rel_valid
);

  `include "pfd_defs.vh"

  // expiry to retirement, not counting cycles with a packet pending or in flight
  localparam int FlushBound = 16;

  int unsigned run;
  int unsigned elapsed;
  int unsigned retired;
  logic clear_q;
  logic flushed;

  wire clear_rise = proc_clear && !clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 0;
      elapsed <= 0;
      retired <= 0;
      clear_q <= 1'b0;
      flushed <= 1'b0;
    end else begin
      clear_q <= proc_clear;
      run <= sch_flush ? run + 1 : 0;
      if (clear_rise) begin
        elapsed <= 2;
        retired <= 0;
        flushed <= 1'b0;
      end else if (proc_clear) begin
        elapsed <= elapsed + int'(dec_bits_idle);
        retired <= retired + int'(retire_bound);
        if (sch_flush) flushed <= 1'b1;
      end
    end
  end

  flush_length :
  assert property (@(posedge clk) disable iff (!rst_n) sch_flush |-> run < PFD_FLUSH_CYCLES)
  else $error("%m: sch_flush high for more than %0d cycles", PFD_FLUSH_CYCLES);

  flush_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_flush && run != 0 |-> run == PFD_FLUSH_CYCLES)
  else $error("%m: sch_flush high for %0d cycles", $sampled(run));

  flush_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sch_flush && run == 0 |-> dec_bits_idle && $past(dec_bits_idle))
  else $error("%m: sch_flush raised with a packet pending or in flight");

  flush_only_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sch_flush |-> proc_clear && !clear_rise)
  else $error("%m: sch_flush without a watchdog expiry");

  clear_follows_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) clear_rise |-> $past(watchdog_expire))
  else $error("%m: processing state cleared without a watchdog expiry");

  // one retirement per flushed job, after its flush and within the bound
  retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) proc_clear && retire_bound |-> retired == 0 && flushed && !sch_flush)
  else $error("%m: flushed job retired twice or before its flush ended");

  retired_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) !proc_clear && clear_q |-> retired == 1)
  else $error("%m: flushed job left with %0d retirements", $sampled(retired));

  retire_failed :
  assert property (@(posedge clk) disable iff (!rst_n) proc_clear && retire_bound |=>
      sch_retire_valid && (sch_retire_code == 4'(PFD_ST_ABORTED) || sch_retire_code == 4'(PFD_ST_WATCHDOG) ||
      sch_retire_code == 4'(PFD_ST_PARITY)))
  else $error("%m: flushed job retired with code %0d", $sampled(sch_retire_code));

  retire_bound_held :
  assert property (@(posedge clk) disable iff (!rst_n) proc_clear && retired == 0 |-> elapsed <= FlushBound)
  else $error("%m: flushed job not retired %0d cycles after the expiry", FlushBound);

  // no request of the flushed job after the expiry, and no beat once the pipeline registers are clear
  no_request_after_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) proc_clear |->
      !sch_fwd_start && !pass_start && !sch_gather_start && !sch_assign_valid && !inv_read_start && !inv_hold_release)
  else $error("%m: request of the flushed job after the expiry");

  no_beat_after_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) proc_clear && clear_q |->
      !sch_pass_valid && !sch_inv_valid && !sch_tz_valid && !sch_ctx_valid && sch_rel_valid == 2'b00)
  else $error("%m: beat of the flushed job after the expiry");

  job_flushed : cover property (@(posedge clk) disable iff (!rst_n) proc_clear && retire_bound);

endmodule

bind pfd_sch pfd_sch_flush_checker u_flush_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .watchdog_expire (u_seq.watchdog_expire),
    .proc_clear      (proc_clear),
    .sch_flush       (sch_flush),
    .dec_bits_idle   (dec_bits_idle),
    .retire_bound    (u_jobs.retire_bound),
    .sch_retire_valid(sch_retire_valid),
    .sch_retire_code (sch_retire_code),
    .sch_fwd_start   (sch_fwd_start),
    .pass_start      (pass_start),
    .sch_gather_start(sch_gather_start),
    .sch_assign_valid(sch_assign_valid),
    .inv_read_start  (inv_read_start),
    .inv_hold_release(inv_hold_release),
    .sch_pass_valid  (sch_pass_valid),
    .sch_inv_valid   (sch_inv_valid),
    .sch_tz_valid    (sch_tz_valid),
    .sch_ctx_valid   (sch_ctx_valid),
    .sch_rel_valid   (sch_rel_valid)
);

// latency bounds of the engines around pfd_sch_seq, which the completion time proof assumes, and
// the completion bound. A latency counts the cycles after its event that are not stall cycles: a
// stall of m_axis_bits, or a permutation bank held for a commit or a rebuild. The flush tests set engine_forced while they hold an engine net low on purpose.
module pfd_sch_bound_props (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  stall,
    input logic                  job_begin,
    input logic                  job_end,
    input logic                  head_finish,
    input logic [           2:0] proc_state,
    input logic [           2:0] feed_state,
    input logic                  feed_done,
    input logic                  all_decided,
    input logic [         116:0] head_desc,
    input logic                  head_retired,
    input logic                  proc_clear,
    input logic                  sch_fwd_start,
    input logic                  sch_fwd_src,
    input logic                  fft_fwd_idle,
    input logic                  pass_start,
    input logic                  pass_busy,
    input logic                  slv_q0_valid,
    input logic                  ic_sh_valid,
    input logic                  inv_hold,
    input logic                  inv_hold_release,
    input logic [           2:0] inv_stream_user,
    input logic                  inv_read_start,
    input logic [           2:0] inv_read_user,
    input logic                  inv_read_busy,
    input logic                  inv_last_ok,
    input logic                  assigning,
    input logic                  ilv_assign_ready,
    input logic                  sch_gather_start,
    input logic                  ilv_gather_valid,
    input logic                  ilv_gather_last,
    input logic [           1:0] dec_done_valid,
    input logic [           5:0] dec_done_user,
    input logic [           1:0] map_var_valid,
    input logic [           5:0] map_var_user,
    input logic                  dec_bits_idle,
    input logic [           1:0] sch_rel_valid,
    input logic                  sch_dec_drop,
    input logic                  job_take,
    input logic [         116:0] job_desc,
    input logic                  retire_valid,
    input logic [           3:0] retire_code
);

  `include "pfd_defs.vh"

  // full-size latency bounds
  localparam int LFwd = 600;
  localparam int LPass = 3000;
  localparam int LInv = 600;
  localparam int LAssign = 800;
  localparam int LDec = 3000;
  localparam int LGather = 600;
  localparam int LBits = 300;

  bit engine_forced = 1'b0;

  function automatic int unsigned older(input int unsigned age, input logic stall);
    older = stall ? age : age + 1;
  endfunction

  wire soft_go = sch_fwd_start && sch_fwd_src;
  wire gather_pop = ilv_gather_valid && ilv_gather_last;

  // forward engine, pass, inverse engine, lane assignment and packet path
  logic fwd_seen;
  int unsigned fwd_age;
  logic pass_seen;
  int unsigned pass_age;
  logic q0_got;
  logic sh_got;
  logic hold_done;
  int unsigned last_wait;
  logic read_seen;
  int unsigned read_age;
  int unsigned assign_wait;
  logic bits_seen;
  int unsigned bits_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_seen <= 1'b0;
      fwd_age <= 0;
      pass_seen <= 1'b0;
      pass_age <= 0;
      q0_got <= 1'b0;
      sh_got <= 1'b0;
      hold_done <= 1'b0;
      last_wait <= 0;
      read_seen <= 1'b0;
      read_age <= 0;
      assign_wait <= 0;
      bits_seen <= 1'b0;
      bits_age <= 0;
    end else begin
      fwd_seen <= !proc_clear && (fwd_seen || sch_fwd_start);
      fwd_age <= sch_fwd_start ? 1 : older(fwd_age, stall);
      pass_seen <= !proc_clear && (pass_seen || pass_start);
      pass_age <= pass_start ? 1 : older(pass_age, stall);
      q0_got <= !pass_start && (q0_got || slv_q0_valid);
      sh_got <= !pass_start && (sh_got || ic_sh_valid);
      hold_done <= !pass_start && (hold_done || inv_hold_release);
      last_wait <= inv_last_ok ? 0 : older(last_wait, stall);
      read_seen <= !proc_clear && (read_seen || inv_read_start);
      read_age <= inv_read_start ? 1 : older(read_age, stall);
      assign_wait <= (assigning && !ilv_assign_ready) ? older(assign_wait, stall) : 0;
      bits_seen <= bits_seen || sch_rel_valid != 2'b00 || sch_dec_drop;
      bits_age <= (sch_rel_valid != 2'b00 || sch_dec_drop) ? 1 : older(bits_age, stall);
    end
  end

  // decoded users of the iteration
  logic [PFD_NU-1:0] fed;
  logic [PFD_NU-1:0] decided;
  logic [PFD_NU-1:0] var_got;
  int unsigned dec_age[PFD_NU];
  logic [PFD_NU-1:0] done_now;
  logic [PFD_NU-1:0] var_now;

  always_comb begin
    done_now = '0;
    var_now  = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (dec_done_valid[lane]) done_now[dec_done_user[lane*3+:3]] = 1'b1;
      if (map_var_valid[lane]) var_now[map_var_user[lane*3+:3]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fed <= '0;
      decided <= '0;
      var_got <= '0;
      for (int user = 0; user < PFD_NU; user++) dec_age[user] <= 0;
    end else if (pass_start || job_begin || proc_clear) begin
      fed <= '0;
      decided <= '0;
      var_got <= '0;
    end else begin
      decided <= decided | done_now;
      var_got <= var_got | var_now;
      for (int user = 0; user < PFD_NU; user++) begin
        if ((inv_hold_release && inv_stream_user == 3'(user)) || (inv_read_start && inv_read_user == 3'(user))) begin
          fed[user] <= 1'b1;
          dec_age[user] <= 1;
        end else begin
          dec_age[user] <= older(dec_age[user], stall);
        end
      end
    end
  end

  // gathers handed out, and those the forward engine has started
  int unsigned gather_started;
  int unsigned gather_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_started <= 0;
      gather_age <= 0;
    end else if (proc_clear) begin
      gather_started <= 0;
    end else begin
      gather_started <= gather_started + int'(soft_go) - int'(gather_pop);
      gather_age <= (gather_pop || (soft_go && gather_started == 0)) ? 1 : older(gather_age, stall);
    end
  end

  // the latency bounds
  wire check = !proc_clear && !engine_forced;

  forward_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !check) !fft_fwd_idle |-> fwd_seen && fwd_age <= LFwd)
  else $error("%m: forward engine busy %0d cycles after its start", $sampled(fwd_age));

  pass_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !check) pass_busy |-> pass_seen && pass_age <= LPass)
  else $error("%m: pass busy %0d cycles after its start", $sampled(pass_age));

  gains_come :
  assert property (@(posedge clk) disable iff (!rst_n || !check)
      pass_seen && pass_age >= LPass && !q0_got |-> slv_q0_valid)
  else $error("%m: no gains %0d cycles after the pass start", LPass);

  shifts_come :
  assert property (@(posedge clk) disable iff (!rst_n || !check)
      pass_seen && pass_age >= LPass && !sh_got |-> ic_sh_valid)
  else $error("%m: no shifts %0d cycles after the pass start", LPass);

  hold_comes :
  assert property (@(posedge clk) disable iff (!rst_n || !check)
      pass_seen && pass_age >= LPass && !hold_done |-> inv_hold)
  else $error("%m: first user's last inverse beat not held %0d cycles after the pass start", LPass);

  last_ok_comes :
  assert property (@(posedge clk) disable iff (!rst_n || !check) !inv_last_ok |-> last_wait < LInv)
  else $error("%m: inverse last beat blocked for %0d cycles", LInv);

  read_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !check) inv_read_busy |-> read_seen && read_age <= LInv)
  else $error("%m: inverse read busy %0d cycles after its start", $sampled(read_age));

  assign_comes :
  assert property (@(posedge clk) disable iff (!rst_n || !check) assigning && !ilv_assign_ready |-> assign_wait < LAssign)
  else $error("%m: lane assignment waited %0d cycles", LAssign);

  gather_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !check) gather_pop |-> gather_started != 0)
  else $error("%m: gather ended before the forward engine started it");

  gather_comes :
  assert property (@(posedge clk) disable iff (!rst_n || !check) gather_started != 0 && gather_age >= LGather |-> gather_pop)
  else $error("%m: gather not ended %0d cycles after its start", LGather);

  bits_idle :
  assert property (@(posedge clk) disable iff (!rst_n || engine_forced) !dec_bits_idle |-> bits_seen && bits_age <= LBits)
  else $error("%m: packets pending %0d cycles after the last decision", $sampled(bits_age));

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    decision_of_fed :
    assert property (@(posedge clk) disable iff (!rst_n || !check)
        dec_done_valid[lane] |-> fed[dec_done_user[lane*3+:3]] && !decided[dec_done_user[lane*3+:3]])
    else $error("%m: decision of user %0d that was not fed or is decided", $sampled(dec_done_user[lane*3+:3]));

    variance_of_fed :
    assert property (@(posedge clk) disable iff (!rst_n || !check)
        map_var_valid[lane] |-> fed[map_var_user[lane*3+:3]] && !var_got[map_var_user[lane*3+:3]])
    else $error("%m: variance of user %0d that was not fed or has one", $sampled(map_var_user[lane*3+:3]));
  end

  decision_once :
  assert property (@(posedge clk) disable iff (!rst_n || !check)
      dec_done_valid == 2'b11 |-> dec_done_user[2:0] != dec_done_user[5:3])
  else $error("%m: two decisions of one user");

  variance_once :
  assert property (@(posedge clk) disable iff (!rst_n || !check)
      map_var_valid == 2'b11 |-> map_var_user[2:0] != map_var_user[5:3])
  else $error("%m: two variances of one user");

  for (genvar user = 0; user < PFD_NU; user++) begin : g_user
    decision_comes :
    assert property (@(posedge clk) disable iff (!rst_n || !check)
        fed[user] && !decided[user] && dec_age[user] >= LDec |-> done_now[user])
    else $error("%m: user %0d not decided %0d cycles after its inverse input", user, LDec);

    variance_comes :
    assert property (@(posedge clk) disable iff (!rst_n || !check)
        fed[user] && !var_got[user] && dec_age[user] >= LDec |-> var_now[user])
    else $error("%m: no variance of user %0d %0d cycles after its inverse input", user, LDec);
  end

  // largest latencies seen, for the report at the end
  int unsigned seen_fwd, seen_pass, seen_gains, seen_last, seen_read, seen_assign, seen_dec, seen_gather,
      seen_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_fwd <= 0;
      seen_pass <= 0;
      seen_gains <= 0;
      seen_last <= 0;
      seen_read <= 0;
      seen_assign <= 0;
      seen_dec <= 0;
      seen_gather <= 0;
      seen_bits <= 0;
    end else if (check) begin
      if (!fft_fwd_idle && fwd_age > seen_fwd) seen_fwd <= fwd_age;
      if (pass_busy && pass_age > seen_pass) seen_pass <= pass_age;
      if (((slv_q0_valid && !q0_got) || (ic_sh_valid && !sh_got) || (inv_hold && !hold_done)) &&
          pass_age > seen_gains) seen_gains <= pass_age;
      if (!inv_last_ok && last_wait + 1 > seen_last) seen_last <= last_wait + 1;
      if (inv_read_busy && read_age > seen_read) seen_read <= read_age;
      if (assigning && !ilv_assign_ready && assign_wait + 1 > seen_assign) seen_assign <= assign_wait + 1;
      for (int user = 0; user < PFD_NU; user++) begin
        if (fed[user] && ((done_now[user] && !decided[user]) || (var_now[user] && !var_got[user])) &&
            dec_age[user] > seen_dec) seen_dec <= dec_age[user];
      end
      if (gather_pop && gather_age > seen_gather) seen_gather <= gather_age;
    end
    if (rst_n && !engine_forced && !dec_bits_idle && bits_age > seen_bits) seen_bits <= bits_age;
  end

  // bounds of the steps of a job and of the whole job, for its antennas, users and largest cap
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateFront = 3'd1;
  localparam logic [2:0] StateIter = 3'd2;
  localparam logic [2:0] StateDrain = 3'd3;
  localparam logic [2:0] StateDone = 3'd4;
  localparam logic [2:0] FeedFirst = 3'd1;
  localparam logic [2:0] FeedHold = 3'd2;
  localparam logic [2:0] FeedDone = 3'd6;

  localparam int StepFront = LFwd + 1;
  localparam int StepFirst = LPass + PFD_MAP_CTX_LATENCY + LAssign + LInv + 4;
  localparam int StepNext = LAssign + LInv + 4;
  localparam int StepDecide = LDec + 3;
  localparam int StepGather = LFwd + LGather + 2;
  localparam int StepDrain = LBits + 8;
  localparam int StepFlush = LBits + 16;

  localparam int MaxInvalidAhead = PFD_QUEUE_DEPTH - 4;

  function automatic int bound_of(input int antennas, input int users, input int iterations,
                                  input int invalid_ahead);
    bound_of = (antennas + 2) * StepFront +
        iterations * (StepFirst + (users - 1) * StepNext + StepDecide + (users + 1) * StepGather + 1) +
        StepDrain + StepFlush + invalid_ahead + 2 + 1;
  endfunction

  // taken jobs without a retirement pulse, oldest first, with a flag for each INVALID one
  logic [PFD_QUEUE_DEPTH:0] taken_invalid;
  int unsigned taken_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_invalid <= '0;
      taken_count <= 0;
    end else begin
      logic [PFD_QUEUE_DEPTH:0] flags;
      int unsigned count;
      flags = taken_invalid;
      count = taken_count;
      if (retire_valid && count != 0) begin
        flags = flags >> 1;
        count--;
      end
      if (job_take && count <= PFD_QUEUE_DEPTH) begin
        flags[count] = job_desc[PFD_D_INVALID];
        count++;
      end
      taken_invalid <= flags;
      taken_count <= count;
    end
  end

  // INVALID jobs ahead of the oldest bound job that have not retired by the end of this cycle
  int unsigned invalid_ahead;

  always_comb begin
    logic leading;
    invalid_ahead = 0;
    leading = 1'b1;
    for (int index = 0; index <= PFD_QUEUE_DEPTH; index++) begin
      if (index >= int'(retire_valid) && index < int'(taken_count) && leading) begin
        if (taken_invalid[index]) invalid_ahead++;
        else leading = 1'b0;
      end
    end
  end

  taken_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count <= PFD_QUEUE_DEPTH)
  else $error("%m: %0d taken jobs wait for retirement", $sampled(taken_count));

  retire_in_take_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> taken_count != 0 && taken_invalid[0] == (retire_code == 4'(PFD_ST_INVALID)))
  else $error("%m: retirement with code %0d is not that of the oldest taken job", $sampled(retire_code));

  int job_antennas;
  int job_users;
  int job_iterations;

  always_comb begin
    job_antennas = 0;
    job_users = 0;
    job_iterations = 0;
    for (int ant = 0; ant < PFD_NA; ant++) job_antennas += int'(head_desc[PFD_D_ANTS+ant]);
    for (int user = 0; user < PFD_NU; user++) begin
      if (head_desc[PFD_D_USERS+user]) begin
        job_users++;
        if (int'(head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:4]) > job_iterations)
          job_iterations = int'(head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:4]);
      end
    end
  end

  logic job_open;
  logic job_forced;

  // each step is timed from its own start, not counting stalls
  wire feed_event = inv_hold_release || inv_read_start;
  wire decided_all = feed_done && all_decided;
  logic decided_was;
  logic clear_was;
  logic finish_was;
  int unsigned retire_wait;
  int unsigned front_age;
  int unsigned feed_age;
  int unsigned gather_step_age;
  int unsigned step_age;
  int unsigned front_starts;
  int unsigned late_gathers;
  int unsigned passes;
  int held_antennas;
  int held_users;
  int held_iterations;

  wire step_restart = job_begin || job_end || head_finish || (proc_clear && !clear_was);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_was <= 1'b0;
      clear_was <= 1'b0;
      finish_was <= 1'b0;
      retire_wait <= 0;
      front_age <= 0;
      feed_age <= 0;
      gather_step_age <= 0;
      step_age <= 0;
      front_starts <= 0;
      late_gathers <= 0;
      passes <= 0;
      held_antennas <= 0;
      held_users <= 0;
      held_iterations <= 0;
    end else begin
      decided_was <= decided_all;
      clear_was <= proc_clear;
      finish_was <= head_finish;
      if (finish_was) retire_wait <= invalid_ahead;
      front_age <= (job_begin || sch_fwd_start) ? 1 : older(front_age, stall);
      feed_age <= (pass_start || feed_event) ? 1 : older(feed_age, stall);
      gather_step_age <= (soft_go || (decided_all && !decided_was)) ? 1 : older(gather_step_age, stall);
      step_age <= step_restart ? 1 : older(step_age, stall);
      if (job_begin) begin
        front_starts <= 0;
        passes <= 0;
        held_antennas <= job_antennas;
        held_users <= job_users;
        held_iterations <= job_iterations;
      end else begin
        if (proc_state == StateFront && sch_fwd_start) front_starts <= front_starts + 1;
        if (pass_start) passes <= passes + 1;
      end
      if (pass_start) begin
        late_gathers <= 0;
      end else if (decided_all && soft_go) begin
        late_gathers <= late_gathers + 1;
      end
    end
  end

  wire check_steps = !engine_forced && !job_forced;
  wire iterating = proc_state == StateIter && !proc_clear;

  front_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      proc_state == StateFront && !proc_clear |-> front_age <= StepFront)
  else $error("%m: no forward start %0d cycles after the begin or the start before", StepFront);

  front_starts_within :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      proc_state == StateFront |-> front_starts <= held_antennas + 2)
  else $error("%m: %0d forward starts before the first pass", $sampled(front_starts));

  first_input_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      iterating && (feed_state == FeedFirst || feed_state == FeedHold) |-> feed_age <= StepFirst)
  else $error("%m: first user's inverse input not released %0d cycles after the pass start", StepFirst);

  next_input_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      iterating && feed_state != FeedFirst && feed_state != FeedHold && feed_state != FeedDone |->
      feed_age <= StepNext)
  else $error("%m: next user's inverse read not started %0d cycles after the input before", StepNext);

  decide_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      iterating && feed_state == FeedDone && !all_decided |-> feed_age <= StepDecide)
  else $error("%m: users not decided %0d cycles after the last inverse input", StepDecide);

  gather_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      iterating && decided_all && decided_was |-> gather_step_age <= StepGather)
  else $error("%m: iteration neither ended nor a gather started %0d cycles after the step before", StepGather);

  late_gathers_within :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps) iterating |-> late_gathers <= held_users)
  else $error("%m: %0d gathers started after the last decision", $sampled(late_gathers));

  drain_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      proc_state == StateDrain && !proc_clear |-> step_age <= StepDrain)
  else $error("%m: drain not done %0d cycles after the last iteration", StepDrain);

  flush_step :
  assert property (@(posedge clk) disable iff (!rst_n || !check_steps)
      proc_clear && clear_was && proc_state != StateDone |-> step_age <= StepFlush)
  else $error("%m: flush not done %0d cycles after the expiry", StepFlush);

  // the finished job retires after the INVALID jobs ahead of it, one a cycle
  invalid_ahead_within :
  assert property (@(posedge clk) disable iff (!rst_n) finish_was |-> invalid_ahead <= MaxInvalidAhead)
  else $error("%m: %0d INVALID jobs ahead of the finished job", $sampled(invalid_ahead));

  retire_step :
  assert property (@(posedge clk) disable iff (!rst_n) proc_state == StateDone |-> step_age <= retire_wait + 2)
  else $error("%m: job not retired %0d cycles after its finish, with %0d INVALID jobs ahead of it",
              $sampled(retire_wait) + 2, $sampled(retire_wait));

  passes_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) proc_state != StateIdle |-> passes <= held_iterations)
  else $error("%m: %0d passes for a cap of %0d", $sampled(passes), $sampled(held_iterations));

  // the whole job
  int unsigned elapsed;
  int job_bound;
  int unsigned jobs_checked;
  int unsigned worst_elapsed;
  int worst_bound;
  int unsigned most_invalid_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      job_forced <= 1'b0;
      elapsed <= 0;
      job_bound <= 0;
      jobs_checked <= 0;
      worst_elapsed <= 0;
      worst_bound <= 0;
      most_invalid_ahead <= 0;
    end else if (job_begin) begin
      job_open <= 1'b1;
      job_forced <= engine_forced;
      job_bound <= bound_of(job_antennas, job_users, job_iterations, 0);
      elapsed <= 1;
    end else if (job_open) begin
      elapsed <= older(elapsed, stall);
      if (finish_was) begin
        job_bound <= bound_of(held_antennas, held_users, held_iterations, int'(invalid_ahead));
        if (invalid_ahead > most_invalid_ahead) most_invalid_ahead <= invalid_ahead;
      end
      if (engine_forced) job_forced <= 1'b1;
      if (head_retired) begin
        job_open <= 1'b0;
        if (!job_forced && !engine_forced) begin
          jobs_checked <= jobs_checked + 1;
          if (elapsed > worst_elapsed) begin
            worst_elapsed <= elapsed;
            worst_bound <= job_bound;
          end
        end
      end
    end
  end

  retire_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n || engine_forced)
      job_open && !job_forced |-> elapsed <= job_bound)
  else $error("%m: job not retired %0d cycles after the begin of its processing", $sampled(job_bound));

  final begin
    $display("completion bound: %0d jobs within their bounds, longest %0d cycles of %0d, at most %0d INVALID jobs ahead of a finished job",
             jobs_checked, worst_elapsed, worst_bound, most_invalid_ahead);
    $display("latencies seen: forward %0d, pass %0d, gains %0d, last %0d, read %0d, assign %0d, decode %0d, gather %0d, bits %0d",
             seen_fwd, seen_pass, seen_gains, seen_last, seen_read, seen_assign, seen_dec, seen_gather, seen_bits);
  end

endmodule

bind pfd_top pfd_sch_bound_props u_sch_bound_props (
    .clk             (clk),
    .rst_n           (u_sch.u_seq.rst_n),
    .stall           ((m_axis_bits_tvalid && !m_axis_bits_tready) || (|u_ilv.bank_hold)),
    .job_begin       (u_sch.u_seq.job_begin),
    .job_end         (u_sch.u_seq.job_end),
    .head_finish     (u_sch.u_seq.head_finish),
    .proc_state      (u_sch.u_seq.proc_q),
    .feed_state      (u_sch.u_seq.u_feed.feed_q),
    .feed_done       (u_sch.u_seq.feed_done),
    .all_decided     (u_sch.u_seq.all_decided),
    .head_desc       (u_sch.u_seq.head_desc),
    .head_retired    (u_sch.u_seq.head_retired),
    .proc_clear      (u_sch.u_seq.proc_clear),
    .sch_fwd_start   (u_sch.u_seq.sch_fwd_start),
    .sch_fwd_src     (u_sch.u_seq.sch_fwd_src),
    .fft_fwd_idle    (u_sch.u_seq.fft_fwd_idle),
    .pass_start      (u_sch.u_seq.pass_start),
    .pass_busy       (u_sch.u_seq.pass_busy),
    .slv_q0_valid    (u_sch.u_seq.slv_q0_valid),
    .ic_sh_valid     (u_sch.u_seq.ic_sh_valid),
    .inv_hold        (u_sch.u_seq.inv_hold),
    .inv_hold_release(u_sch.u_seq.inv_hold_release),
    .inv_stream_user (u_sch.u_seq.inv_stream_user),
    .inv_read_start  (u_sch.u_seq.inv_read_start),
    .inv_read_user   (u_sch.u_seq.inv_read_user),
    .inv_read_busy   (u_sch.u_seq.inv_read_busy),
    .inv_last_ok     (u_sch.u_seq.inv_last_ok),
    .assigning       (u_sch.u_seq.u_feed.assigning),
    .ilv_assign_ready(u_sch.u_seq.ilv_assign_ready),
    .sch_gather_start(u_sch.u_seq.sch_gather_start),
    .ilv_gather_valid(u_sch.u_seq.ilv_gather_valid),
    .ilv_gather_last (u_sch.u_seq.ilv_gather_last),
    .dec_done_valid  (u_sch.u_seq.dec_done_valid),
    .dec_done_user   (u_sch.u_seq.dec_done_user),
    .map_var_valid   (u_sch.u_seq.map_var_valid),
    .map_var_user    (u_sch.u_seq.map_var_user),
    .dec_bits_idle   (u_sch.u_seq.dec_bits_idle),
    .sch_rel_valid   (u_sch.u_seq.sch_rel_valid),
    .sch_dec_drop    (u_sch.u_seq.sch_dec_drop),
    .job_take        (sch_job_take),
    .job_desc        (ctl_job_desc),
    .retire_valid    (sch_retire_valid),
    .retire_code     (sch_retire_code)
);
