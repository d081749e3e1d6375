module pfd_sch_slots_fv (
    input logic clk,
    input logic rst_n,
    input logic ctl_enable,
    input logic s_axis_est_tvalid,
    input logic [23:0] s_axis_est_tdata,
    input logic [24:0] s_axis_est_tuser,
    input logic s_axis_est_tlast,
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
    input logic est_rd_en,
    input logic est_rd_slot,
    input logic [9:0] est_rd_addr,
    input logic head_slot_release,
    input logic head_finish,
    input logic [3:0] finish_code,
    input logic [7:0] finish_crc,
    input logic [31:0] finish_iters,
    input logic [15:0] finish_pivots,
    input logic job_waiting
);

  `include "pfd_defs.vh"

  localparam int Bound = 4;
  localparam int Taken = PFD_QUEUE_DEPTH;
  localparam int PositionWidth = 2;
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

  // units under proof, connected as in pfd_sch
  logic                   s_axis_est_tready;
  logic                   est_job_valid;
  logic [PFD_BLOCK_W-1:0] est_job_block;
  logic [            1:0] est_slot_free;
  logic                   est_take;
  logic                   est_take_slot;
  logic                   est_done;
  logic [            3:0] est_code;
  logic                   est_beat;
  logic [           31:0] est_age;
  logic                   est_captured;
  logic                   est_job_stop;
  logic [PFD_H_BUS_W-1:0] est_rd_h;
  logic [ 2*PFD_N0_W-1:0] slot_n0;
  logic [ 2*PFD_EH_W-1:0] slot_eh;
  logic                   est_perr;

  pfd_sch_estfrm u_estfrm (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_enable       (ctl_enable),
      .s_axis_est_tvalid(s_axis_est_tvalid),
      .s_axis_est_tready(s_axis_est_tready),
      .s_axis_est_tdata (s_axis_est_tdata),
      .s_axis_est_tuser (s_axis_est_tuser),
      .s_axis_est_tlast (s_axis_est_tlast),
      .job_valid        (est_job_valid),
      .job_block        (est_job_block),
      .job_stop         (est_job_stop),
      .job_waiting      (job_waiting),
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
  logic [        Bound-1:0] failed_before;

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

  // pfd_sch_seq finishes and releases only the head job once its blocks are in, and it releases the
  // sample slot once, no later than it finishes the job. It finishes a job stopped in reception with
  // the head code, and a job aborted before the cycle ahead of its finish with a failure code (an
  // abort that reaches the sequencer in the cycle of the finish comes too late). pfd_fft reports only
  // bound jobs.
  always @* begin
    if (rst_n) begin
      assume (!head_finish || (bound_count != '0 && head_ready && !finished[0] &&
          (released[0] || head_slot_release)));
      assume (!head_slot_release || (bound_count != '0 && head_ready && !released[0]));
      assume (!fft_rx_done || fft_any);
      assume (!(head_finish && bound_count != '0 && fail_rx[0]) || finish_code == head_code);
      assume (!(head_finish && bound_count != '0 && failed_before[0]) ||
          (finish_code != CodeOk && finish_code != CodeCrc));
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
      failed_before <= '0;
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
      logic [Bound-1:0] before_next;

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
      before_next = failed;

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
      end
      if (fft_rx_done) begin
        fft_next[fft_position] = 1'b1;
      end
      if (head_slot_release) begin
        released_next[0] = 1'b1;
      end
      if (head_finish) begin
        finished_next[0]      = 1'b1;
        code_next[0]          = finish_code;
        finish_failed_next[0] = failed_before[0];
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
        end
        failed_next  = failed_next >> 1;
        fail_rx_next = fail_rx_next >> 1;
        timeout_next = timeout_next >> 1;
        stop_next    = stop_next >> 1;
        finish_failed_next = finish_failed_next >> 1;
        before_next = before_next >> 1;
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
          before_next[PositionWidth'(bound_next)] = 1'b0;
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
      failed_before <= before_next;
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
      estimates_stop :
      assert (!(est_any && fail_rx[est_position]) || (est_done && !est_take && !est_beat &&
          !u_estfrm.in_ready));
    end
  end

  // induction strengthening, the job rings and the estimates framer follow the reference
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
           (!finish_failed[0] || (code[0] != CodeOk && code[0] != CodeCrc && failed[0]))));
      capture_in_step :
      assert (u_estfrm.capture_q == (est_any && owns[est_position]) &&
          (!u_estfrm.capture_q || eslot[est_position] == u_estfrm.slot_q));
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
            u_jobs.fft_done_q[index] == fft_reported[position]);
        failures_in_step :
        assert (u_jobs.fail_q[index] == failed[position] && u_jobs.fail_rx_q[index] == fail_rx[position] &&
            u_jobs.fail_timeout_q[index] == fail_timeout[position] &&
            u_jobs.stop_sent_q[index] == stop_sent[position] &&
            u_jobs.desc_q[index][7:0] == tag[position] && (!fail_timeout[position] || fail_rx[position]) &&
            (!fail_rx[position] || failed[position]) && (!stop_sent[position] || fail_rx[position]) &&
            (!failed_before[position] || failed[position]));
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

  // a presented job shows as waiting one cycle later, and with no job the estimates framer holds a
  // start beat exactly while a job waits
  logic waiting_expected;
  logic held_for_job;
  logic pending_start;

  assign pending_start = ctl_enable && u_estfrm.in_valid && u_estfrm.start_beat &&
      !u_estfrm.capture_q && !est_job_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_expected <= 1'b0;
      held_for_job     <= 1'b0;
    end else begin
      waiting_expected <= ctl_job_valid;
      held_for_job     <= pending_start && job_waiting;
    end
  end

  always @* begin
    if (rst_n) begin
      waiting_as_specified : assert (sch_job_waiting == waiting_expected);
      start_held_for_waiting_job : assert (!pending_start || u_estfrm.in_ready == !job_waiting);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (held_for_job && est_take);
      cover (retire_bound_now && owns[0] && bound_count == 3'd2);
      cover (est_take && owned != 2'b00);
      cover (retire_now && taken_invalid[0] && bound_count != '0);
      cover (sch_retire_valid && retire_was_stopped && sch_retire_code == CodeAborted);
      cover (sch_retire_valid && retire_was_stopped && sch_retire_code == CodeTimeout);
      cover (sch_retire_valid && retire_was_failed && !retire_was_stopped);
      cover (u_jobs.stop_issue && stop_position != 3'(fft_position));
      cover (est_any && fail_rx[est_position] && u_estfrm.capture_q);
    end
  end

endmodule
