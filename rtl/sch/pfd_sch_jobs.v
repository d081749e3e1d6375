module pfd_sch_jobs (
    clk,
    rst_n,
    ctl_job_valid,
    ctl_job_desc,
    ctl_abort_valid,
    ctl_abort_all,
    ctl_abort_tag,
    ctl_rx_timeout,
    sch_job_take,
    sch_job_waiting,
    sch_bind_valid,
    sch_bind_slot,
    sch_bind_block,
    sch_bind_mask,
    sch_bind_prefix,
    est_job_valid,
    est_job_block,
    est_slot_free,
    est_take,
    est_take_slot,
    est_done,
    est_code,
    est_age,
    est_captured,
    est_beat,
    est_job_stop,
    fft_rx_done,
    fft_rx_slot,
    fft_rx_code,
    fft_rx_shift,
    fft_rx_age,
    fft_rx_captured,
    fft_rx_beat,
    sch_rx_stop,
    sch_rx_stop_slot,
    head_valid,
    head_ready,
    head_code,
    head_desc,
    head_sslot,
    head_eslot,
    head_shift,
    head_abort,
    head_slot_release,
    head_finish,
    finish_code,
    finish_crc,
    finish_iters,
    finish_pivots,
    head_retired,
    sch_retire_valid,
    sch_retire_code,
    sch_retire_crc,
    sch_retire_iters,
    sch_retire_pivots,
    sch_retire_cycles,
    sch_slot_release,
    sch_slot_release_slot,
    busy_rx
);

  `include "pfd_defs.vh"

  localparam integer CODE_W = 4;
  localparam integer SHIFT_W = 4;
  localparam integer CYCLES_W = 32;
  localparam integer PIVOTS_W = 16;
  localparam integer ITERS_W = PFD_NU * 4;
  localparam integer ENTRIES = 4;
  localparam integer ENTRY_W = 2;
  localparam integer ORDER_DEPTH = PFD_QUEUE_DEPTH;
  localparam integer ORDER_W = 4;

  localparam [CODE_W-1:0] CODE_OK = PFD_ST_OK[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_INVALID = PFD_ST_INVALID[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_MALFORMED = PFD_ST_MALFORMED[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_MISSING = PFD_ST_MISSING[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_ABORTED = PFD_ST_ABORTED[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_TIMEOUT = PFD_ST_TIMEOUT[CODE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_job_valid;
  input wire [PFD_DESC_W-1:0] ctl_job_desc;
  input wire ctl_abort_valid;
  input wire ctl_abort_all;
  input wire [PFD_TAG_W-1:0] ctl_abort_tag;
  input wire [CYCLES_W-1:0] ctl_rx_timeout;
  output wire sch_job_take;
  output reg sch_job_waiting;
  output reg sch_bind_valid;
  output reg sch_bind_slot;
  output reg [PFD_BLOCK_W-1:0] sch_bind_block;
  output reg [PFD_NA-1:0] sch_bind_mask;
  output reg [7:0] sch_bind_prefix;
  output wire est_job_valid;
  output wire [PFD_BLOCK_W-1:0] est_job_block;
  output wire [1:0] est_slot_free;
  input wire est_take;
  input wire est_take_slot;
  input wire est_done;
  input wire [CODE_W-1:0] est_code;
  input wire [CYCLES_W-1:0] est_age;
  input wire est_captured;
  input wire est_beat;
  output wire est_job_stop;
  input wire fft_rx_done;
  input wire fft_rx_slot;
  input wire [CODE_W-1:0] fft_rx_code;
  input wire [SHIFT_W-1:0] fft_rx_shift;
  input wire [CYCLES_W-1:0] fft_rx_age;
  input wire fft_rx_captured;
  input wire [1:0] fft_rx_beat;
  output reg sch_rx_stop;
  output reg sch_rx_stop_slot;
  output wire head_valid;
  output wire head_ready;
  output wire [CODE_W-1:0] head_code;
  output wire [PFD_DESC_W-1:0] head_desc;
  output wire head_sslot;
  output wire head_eslot;
  output wire [SHIFT_W-1:0] head_shift;
  output wire head_abort;
  input wire head_slot_release;
  input wire head_finish;
  input wire [CODE_W-1:0] finish_code;
  input wire [PFD_NU-1:0] finish_crc;
  input wire [ITERS_W-1:0] finish_iters;
  input wire [PIVOTS_W-1:0] finish_pivots;
  output reg head_retired;
  output reg sch_retire_valid;
  output reg [CODE_W-1:0] sch_retire_code;
  output reg [PFD_NU-1:0] sch_retire_crc;
  output reg [ITERS_W-1:0] sch_retire_iters;
  output reg [PIVOTS_W-1:0] sch_retire_pivots;
  output reg [CYCLES_W-1:0] sch_retire_cycles;
  output reg sch_slot_release;
  output reg sch_slot_release_slot;
  output wire busy_rx;

  integer entry;
  integer failed;

  // taken jobs in push order, one flag per job, set for an INVALID one
  reg [ORDER_DEPTH-1:0] order_invalid_q;
  reg [ORDER_W:0] order_head_q;
  reg [ORDER_W:0] order_tail_q;

  // bound jobs, oldest at the head
  reg [PFD_DESC_W-1:0] desc_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] sslot_q;
  reg [ENTRIES-1:0] eslot_q;
  reg [ENTRIES-1:0] eslot_valid_q;
  reg [ENTRIES-1:0] est_done_q;
  reg [ENTRIES-1:0] fft_done_q;
  reg [CODE_W-1:0] est_code_q[0:ENTRIES-1];
  reg [CODE_W-1:0] fft_code_q[0:ENTRIES-1];
  reg [SHIFT_W-1:0] shift_q[0:ENTRIES-1];
  reg [CYCLES_W-1:0] cycles_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] captured_q;
  reg [ENTRIES-1:0] fail_q;
  reg [ENTRIES-1:0] fail_rx_q;
  reg [ENTRIES-1:0] fail_timeout_q;
  reg [ENTRIES-1:0] stop_sent_q;
  reg [ENTRY_W:0] head_q;
  reg [ENTRY_W:0] tail_q;
  reg [ENTRY_W:0] est_ptr_q;
  reg [ENTRY_W:0] fft_ptr_q;

  // slot ownership
  reg next_sslot_q;
  reg [1:0] eslot_free_q;

  // finished head job
  reg finished_q;
  reg [CODE_W-1:0] finished_code_q;
  reg [PFD_NU-1:0] finished_crc_q;
  reg [ITERS_W-1:0] finished_iters_q;
  reg [PIVOTS_W-1:0] finished_pivots_q;

  wire [ENTRY_W-1:0] head_index = head_q[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] tail_index = tail_q[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] est_index = est_ptr_q[ENTRY_W-1:0];
  wire [ENTRY_W-1:0] fft_index = fft_ptr_q[ENTRY_W-1:0];
  wire ring_empty = (head_q == tail_q);
  wire ring_full = (head_q == {!tail_q[ENTRY_W], tail_q[ENTRY_W-1:0]});
  wire order_empty = (order_head_q == order_tail_q);
  wire order_full = (order_head_q == {!order_tail_q[ORDER_W], order_tail_q[ORDER_W-1:0]});

  // intake
  wire job_invalid = ctl_job_desc[PFD_D_INVALID];
  // the sample framers keep two announced jobs, and a job whose slot is still held waits there
  wire [ENTRY_W:0] rx_pending = tail_q - fft_ptr_q;
  wire take_slot = next_sslot_q;
  wire take = ctl_job_valid && !order_full && (job_invalid || (!ring_full && (rx_pending < 3'd2)));
  wire bind_job = take && !job_invalid;

  // a presented job, so that a framer with no job keeps a start beat until the job is announced.
  // INVALID jobs count too, or a valid job behind one would be missed in the cycle it is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_job_waiting <= 1'b0;
    end else begin
      sch_job_waiting <= ctl_job_valid;
    end
  end

  // retirement
  wire order_head_invalid = order_invalid_q[order_head_q[ORDER_W-1:0]];
  wire retire_invalid = !order_empty && order_head_invalid;
  wire retire_bound = !order_empty && !order_head_invalid && finished_q;
  wire retire = retire_invalid || retire_bound;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_invalid_q <= {ORDER_DEPTH{1'b0}};
      order_head_q    <= {(ORDER_W + 1) {1'b0}};
      order_tail_q    <= {(ORDER_W + 1) {1'b0}};
    end else begin
      if (take) begin
        order_invalid_q[order_tail_q[ORDER_W-1:0]] <= job_invalid;
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (retire) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  // abort of the bound jobs and of the job taken in this cycle, an INVALID job is never bound
  wire [ENTRY_W:0] ring_count = tail_q - head_q;
  wire abort_take = ctl_abort_valid && bind_job &&
      (ctl_abort_all || (ctl_job_desc[PFD_D_TAG+:PFD_TAG_W] == ctl_abort_tag));
  wire [ENTRIES-1:0] abort_hit;
  wire [ENTRIES-1:0] rx_ended;

  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_abort
      localparam [ENTRY_W-1:0] INDEX = slot;
      wire [ENTRY_W-1:0] offset = INDEX - head_index;
      wire in_ring = ({1'b0, offset} < ring_count);
      wire tag_match = ctl_abort_all || (desc_q[slot][PFD_D_TAG+:PFD_TAG_W] == ctl_abort_tag);

      assign rx_ended[slot]  = est_done_q[slot] && fft_done_q[slot];
      assign abort_hit[slot] = ctl_abort_valid && in_ring && tag_match && !fail_q[slot];
    end
  endgenerate

  // input watchdog on the oldest job that a framer has not reported
  wire [ENTRY_W:0] est_distance = est_ptr_q - head_q;
  wire [ENTRY_W:0] fft_distance = fft_ptr_q - head_q;
  wire [ENTRY_W:0] watch_ptr = (est_distance <= fft_distance) ? est_ptr_q : fft_ptr_q;
  wire [ENTRY_W-1:0] watch_index = watch_ptr[ENTRY_W-1:0];
  wire watch_valid = (watch_ptr != tail_q);
  wire watch_fft_beat = fft_rx_beat[sslot_q[watch_index]] && !fft_done_q[watch_index];
  wire watch_beat = watch_fft_beat || (est_beat && (est_ptr_q == watch_ptr));

  reg [ENTRY_W:0] watch_prev_q;
  reg watch_prev_valid_q;
  wire watch_timeout;

  pfd_watchdog #(
      .COUNT_W(CYCLES_W)
  ) u_watchdog (
      .clk    (clk),
      .rst_n  (rst_n),
      .active (watch_valid),
      .restart(!watch_prev_valid_q || (watch_ptr != watch_prev_q) || watch_beat),
      .limit  (ctl_rx_timeout),
      .expire (watch_timeout)
  );

  wire watch_expire = watch_timeout && !fail_q[watch_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_prev_q       <= {(ENTRY_W + 1) {1'b0}};
      watch_prev_valid_q <= 1'b0;
    end else begin
      watch_prev_q       <= watch_ptr;
      watch_prev_valid_q <= watch_valid;
    end
  end

  // stops to pfd_fft, for the two jobs its framers may hold, oldest first
  wire [ENTRY_W:0] fft_second_ptr = fft_ptr_q + 1'b1;
  wire [ENTRY_W-1:0] fft_second_index = fft_second_ptr[ENTRY_W-1:0];
  wire stop_first = (fft_ptr_q != tail_q) && !fft_rx_done && fail_rx_q[fft_index] && !stop_sent_q[fft_index];
  wire stop_second = (fft_ptr_q != tail_q) && (fft_second_ptr != tail_q) && fail_rx_q[fft_second_index] &&
      !stop_sent_q[fft_second_index];
  wire stop_issue = stop_first || stop_second;
  wire [ENTRY_W-1:0] stop_index = stop_first ? fft_index : fft_second_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q           <= {ENTRIES{1'b0}};
      fail_rx_q        <= {ENTRIES{1'b0}};
      fail_timeout_q   <= {ENTRIES{1'b0}};
      stop_sent_q      <= {ENTRIES{1'b0}};
      sch_rx_stop      <= 1'b0;
      sch_rx_stop_slot <= 1'b0;
    end else begin
      for (failed = 0; failed < ENTRIES; failed = failed + 1) begin
        if (abort_hit[failed]) begin
          fail_q[failed]    <= 1'b1;
          fail_rx_q[failed] <= !rx_ended[failed];
        end else if (watch_expire && (watch_index == failed[ENTRY_W-1:0])) begin
          fail_q[failed]         <= 1'b1;
          fail_rx_q[failed]      <= 1'b1;
          fail_timeout_q[failed] <= 1'b1;
        end
      end
      if (bind_job) begin
        fail_q[tail_index]         <= abort_take;
        fail_rx_q[tail_index]      <= abort_take;
        fail_timeout_q[tail_index] <= 1'b0;
        stop_sent_q[tail_index]    <= 1'b0;
      end
      if (stop_issue) begin
        stop_sent_q[stop_index] <= 1'b1;
      end

      sch_rx_stop <= stop_issue;
      if (stop_issue) begin
        sch_rx_stop_slot <= sslot_q[stop_index];
      end
    end
  end

  // cycles since the port took the latest last beat of each job, from the framers' reports
  wire [CYCLES_W-1:0] cycles_next[0:ENTRIES-1];
  wire [ENTRIES-1:0] captured_next;

  function [CYCLES_W-1:0] older;
    input [CYCLES_W-1:0] cycles;
    begin
      older = (&cycles) ? cycles : cycles + 1'b1;
    end
  endfunction

  genvar job;
  generate
    for (job = 0; job < ENTRIES; job = job + 1) begin : g_cycles
      wire est_report = est_done && est_captured && (est_index == job);
      wire fft_report = fft_rx_done && fft_rx_captured && (fft_index == job);

      pfd_age_min #(
          .COUNT(3),
          .AGE_W(CYCLES_W)
      ) u_age_min (
          .valid   ({captured_q[job], est_report, fft_report}),
          .age     ({cycles_q[job], est_age, fft_rx_age}),
          .any     (captured_next[job]),
          .next_age(cycles_next[job])
      );
    end
  endgenerate

  // bound job state

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sslot_q       <= {ENTRIES{1'b0}};
      eslot_q       <= {ENTRIES{1'b0}};
      eslot_valid_q <= {ENTRIES{1'b0}};
      est_done_q    <= {ENTRIES{1'b0}};
      fft_done_q    <= {ENTRIES{1'b0}};
      captured_q    <= {ENTRIES{1'b0}};
      head_q        <= {(ENTRY_W + 1) {1'b0}};
      tail_q        <= {(ENTRY_W + 1) {1'b0}};
      est_ptr_q     <= {(ENTRY_W + 1) {1'b0}};
      fft_ptr_q     <= {(ENTRY_W + 1) {1'b0}};
      next_sslot_q  <= 1'b0;
      eslot_free_q  <= 2'b11;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        est_code_q[entry] <= CODE_OK;
        fft_code_q[entry] <= CODE_OK;
        shift_q[entry]    <= {SHIFT_W{1'b0}};
        cycles_q[entry]   <= {CYCLES_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        cycles_q[entry]   <= cycles_next[entry];
        captured_q[entry] <= captured_next[entry];
      end

      if (bind_job) begin
        sslot_q[tail_index]       <= take_slot;
        eslot_valid_q[tail_index] <= 1'b0;
        est_done_q[tail_index]    <= 1'b0;
        fft_done_q[tail_index]    <= 1'b0;
        captured_q[tail_index]    <= 1'b0;
        next_sslot_q              <= !next_sslot_q;
        tail_q                    <= tail_q + 1'b1;
      end

      if (est_take) begin
        eslot_q[est_index]          <= est_take_slot;
        eslot_valid_q[est_index]    <= 1'b1;
        eslot_free_q[est_take_slot] <= 1'b0;
      end
      if (est_done) begin
        est_done_q[est_index] <= 1'b1;
        est_code_q[est_index] <= est_code;
        est_ptr_q             <= est_ptr_q + 1'b1;
      end

      if (fft_rx_done) begin
        fft_done_q[fft_index] <= 1'b1;
        fft_code_q[fft_index] <= fft_rx_code;
        shift_q[fft_index]    <= fft_rx_shift;
        fft_ptr_q             <= fft_ptr_q + 1'b1;
      end

      if (retire_bound) begin
        if (eslot_valid_q[head_index]) begin
          eslot_free_q[eslot_q[head_index]] <= 1'b1;
        end
        eslot_valid_q[head_index] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bind_job) begin
      desc_q[tail_index] <= ctl_job_desc;
    end
  end

  // the retirement pulse follows by one cycle, and a job without input reports zero
  wire [CYCLES_W-1:0] head_age = older(cycles_q[head_index]);
  wire [CYCLES_W-1:0] head_cycles = (captured_q[head_index] && !fail_rx_q[head_index]) ? head_age :
      {CYCLES_W{1'b0}};

  // result of the head job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_q        <= 1'b0;
      finished_code_q   <= CODE_OK;
      finished_crc_q    <= {PFD_NU{1'b0}};
      finished_iters_q  <= {ITERS_W{1'b0}};
      finished_pivots_q <= {PIVOTS_W{1'b0}};
    end else begin
      if (head_finish) begin
        finished_q        <= 1'b1;
        finished_code_q   <= finish_code;
        finished_crc_q    <= finish_crc;
        finished_iters_q  <= finish_iters;
        finished_pivots_q <= finish_pivots;
      end else if (retire_bound) begin
        finished_q <= 1'b0;
      end
    end
  end

  // announcement, retirement and slot release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bind_valid        <= 1'b0;
      sch_bind_slot         <= 1'b0;
      sch_bind_block        <= {PFD_BLOCK_W{1'b0}};
      sch_bind_mask         <= {PFD_NA{1'b0}};
      sch_bind_prefix       <= 8'd0;
      head_retired          <= 1'b0;
      sch_retire_valid      <= 1'b0;
      sch_retire_code       <= CODE_OK;
      sch_retire_crc        <= {PFD_NU{1'b0}};
      sch_retire_iters      <= {ITERS_W{1'b0}};
      sch_retire_pivots     <= {PIVOTS_W{1'b0}};
      sch_retire_cycles     <= {CYCLES_W{1'b0}};
      sch_slot_release      <= 1'b0;
      sch_slot_release_slot <= 1'b0;
    end else begin
      sch_bind_valid <= bind_job;
      if (bind_job) begin
        sch_bind_slot   <= take_slot;
        sch_bind_block  <= ctl_job_desc[PFD_D_BLOCK+:PFD_BLOCK_W];
        sch_bind_mask   <= ctl_job_desc[PFD_D_ANTS+:PFD_NA];
        sch_bind_prefix <= ctl_job_desc[PFD_D_PREFIX+:8];
      end

      head_retired     <= retire_bound;
      sch_retire_valid <= retire;
      if (retire_invalid) begin
        sch_retire_code   <= CODE_INVALID;
        sch_retire_crc    <= {PFD_NU{1'b0}};
        sch_retire_iters  <= {ITERS_W{1'b0}};
        sch_retire_pivots <= {PIVOTS_W{1'b0}};
        sch_retire_cycles <= {CYCLES_W{1'b0}};
      end else if (retire_bound) begin
        sch_retire_code   <= finished_code_q;
        sch_retire_crc    <= finished_crc_q;
        sch_retire_iters  <= finished_iters_q;
        sch_retire_pivots <= finished_pivots_q;
        sch_retire_cycles <= head_cycles;
      end

      sch_slot_release <= head_slot_release;
      if (head_slot_release) begin
        sch_slot_release_slot <= sslot_q[head_index];
      end
    end
  end

  // reception result, MALFORMED before MISSING as over the antennas
  wire [CODE_W-1:0] head_est_code = est_code_q[head_index];
  wire [CODE_W-1:0] head_fft_code = fft_code_q[head_index];
  wire head_malformed = (head_est_code == CODE_MALFORMED) || (head_fft_code == CODE_MALFORMED);
  wire head_missing = (head_est_code == CODE_MISSING) || (head_fft_code == CODE_MISSING);

  assign sch_job_take = take;
  assign est_job_valid = (est_ptr_q != tail_q);
  assign est_job_block = desc_q[est_index][PFD_D_BLOCK+:PFD_BLOCK_W];
  assign est_slot_free = eslot_free_q;
  assign head_valid = !ring_empty;
  assign head_ready = !ring_empty && est_done_q[head_index] && fft_done_q[head_index];
  // a stop in reception decides at once, an abort after it only when the reception was clean
  wire head_fail_rx = fail_rx_q[head_index];
  wire head_fail = fail_q[head_index];
  wire [CODE_W-1:0] head_fail_code = fail_timeout_q[head_index] ? CODE_TIMEOUT : CODE_ABORTED;

  assign head_code = head_fail_rx ? head_fail_code : head_malformed ? CODE_MALFORMED :
      head_missing ? CODE_MISSING : head_fail ? head_fail_code : CODE_OK;
  assign head_abort = !ring_empty && head_fail;
  assign est_job_stop = (est_ptr_q != tail_q) && fail_rx_q[est_index];
  assign head_desc = desc_q[head_index];
  assign head_sslot = sslot_q[head_index];
  assign head_eslot = eslot_q[head_index];
  assign head_shift = shift_q[head_index];
  assign busy_rx = (est_ptr_q != tail_q) || (fft_ptr_q != tail_q);

  // the slot field only serves the bound checker, completions arrive in order
  wire unused_rx_slot = fft_rx_slot;

endmodule
