module pfd_ctl_queue_fv (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [116:0] push_desc,
    input logic [15:0] push_banks,
    input logic [1:0] push_tables,
    input logic job_take,
    input logic [15:0] bank_valid,
    input logic retire_valid,
    input logic [3:0] retire_code,
    input logic [7:0] retire_crc,
    input logic [31:0] retire_iters,
    input logic [15:0] retire_pivots,
    input logic [31:0] retire_cycles,
    input logic abort_valid,
    input logic abort_all,
    input logic [7:0] abort_tag,
    input logic status_tready
);

  `include "pfd_defs.vh"

  localparam int Depth = PFD_QUEUE_DEPTH;
  localparam int PointerWidth = 4;
  localparam int CountWidth = PointerWidth + 1;
  localparam int RecordBeats = PFD_STATUS_BEATS;
  localparam logic [3:0] CodeAborted = 4'(PFD_ST_ABORTED);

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

  // unit under proof
  logic [  CountWidth-1:0] count;
  logic                    empty_after_free;
  logic [ PFD_BLOCK_W-1:0] newest_block;
  logic [   PFD_BANKS-1:0] busy_banks;
  logic [             1:0] busy_tables;
  logic                    job_valid;
  logic [  PFD_DESC_W-1:0] job_desc;
  logic                    retired_valid;
  logic [             3:0] retired_crc_fails;
  logic [            15:0] retired_pivots;
  logic                    status_tvalid;
  logic [PFD_STATUS_W-1:0] status_tdata;
  logic                    status_tlast;
  logic                    record_sent;
  logic [             3:0] record_code;

  pfd_ctl_queue u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_valid       (push_valid),
      .push_desc        (push_desc),
      .push_banks       (push_banks),
      .push_tables      (push_tables),
      .count            (count),
      .empty_after_free (empty_after_free),
      .newest_block     (newest_block),
      .busy_banks       (busy_banks),
      .busy_tables      (busy_tables),
      .job_valid        (job_valid),
      .job_desc         (job_desc),
      .job_take         (job_take),
      .bank_valid       (bank_valid),
      .retire_valid     (retire_valid),
      .retire_code      (retire_code),
      .retire_crc       (retire_crc),
      .retire_iters     (retire_iters),
      .retire_pivots    (retire_pivots),
      .retire_cycles    (retire_cycles),
      .retired_valid    (retired_valid),
      .retired_crc_fails(retired_crc_fails),
      .retired_pivots   (retired_pivots),
      .abort_valid      (abort_valid),
      .abort_all        (abort_all),
      .abort_tag        (abort_tag),
      .status_tvalid    (status_tvalid),
      .status_tready    (status_tready),
      .status_tdata     (status_tdata),
      .status_tlast     (status_tlast),
      .record_sent      (record_sent),
      .record_code      (record_code)
  );

  // reference queue of the accepted pushes, each until its record has left
  logic [       Depth-1:0] held;
  logic [       Depth-1:0] taken;
  logic [       Depth-1:0] retired;
  logic [       Depth-1:0] invalid;
  logic [             7:0] tag                 [Depth];
  logic [             3:0] code                [Depth];
  logic [PointerWidth-1:0] head;
  logic [PointerWidth-1:0] tail;
  logic [  CountWidth-1:0] jobs;

  // jobs taken by pfd_sch and not yet retired, in take order
  logic [PointerWidth-1:0] take_order          [Depth];
  logic [PointerWidth-1:0] order_read;
  logic [PointerWidth-1:0] order_write;
  logic [  CountWidth-1:0] order_count;

  // sch retirement, one cycle in flight
  logic                    retire_pending;
  logic [PointerWidth-1:0] retire_index;
  logic [             3:0] retire_pending_code;

  // record stream
  logic [             1:0] beat;
  logic                    record_beat;
  logic                    record_done;
  logic                    status_stalled;

  assign record_beat = status_tvalid && status_tready;
  assign record_done = record_beat && beat == 2'(RecordBeats - 1);

  // the job to offer, the oldest one neither taken nor aborted
  logic                    offer_exists;
  logic [PointerWidth-1:0] offer_index;

  always @* begin
    offer_exists = 1'b0;
    offer_index  = head;
    for (int offset = Depth - 1; offset >= 0; offset--) begin
      if (CountWidth'(offset) < jobs && !taken[PointerWidth'(head + offset)] &&
          !retired[PointerWidth'(head + offset)]) begin
        offer_exists = 1'b1;
        offer_index  = PointerWidth'(head + offset);
      end
    end
  end

  logic take_here;
  logic [Depth-1:0] abort_hit;

  assign take_here = job_take && job_valid;

  always @* begin
    for (int index = 0; index < Depth; index++) begin
      abort_hit[index] = abort_valid && held[index] && !taken[index] && !retired[index] &&
          !invalid[index] && !(take_here && offer_index == PointerWidth'(index)) &&
          (abort_all || tag[index] == abort_tag);
    end
  end

  // pfd_ctl pushes only into a free entry, pfd_sch retires the jobs it took in take order
  always @* begin
    if (rst_n) begin
      assume (!push_valid || jobs < CountWidth'(Depth) || record_done);
      assume (!retire_valid || order_count != '0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held           <= '0;
      taken          <= '0;
      retired        <= '0;
      head           <= '0;
      tail           <= '0;
      jobs           <= '0;
      order_read     <= '0;
      order_write    <= '0;
      order_count    <= '0;
      retire_pending <= 1'b0;
      beat           <= '0;
      status_stalled <= 1'b0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        if (abort_hit[index]) begin
          retired[index] <= 1'b1;
          code[index]    <= CodeAborted;
        end
      end

      retire_pending <= retire_valid;
      if (retire_valid) begin
        retire_index        <= take_order[order_read];
        retire_pending_code <= retire_code;
        order_read          <= order_read + 1'b1;
      end
      if (retire_pending) begin
        retired[retire_index] <= 1'b1;
        code[retire_index]    <= retire_pending_code;
      end

      if (take_here) begin
        taken[offer_index]      <= 1'b1;
        take_order[order_write] <= offer_index;
        order_write             <= order_write + 1'b1;
      end
      order_count <= order_count + CountWidth'(take_here) - CountWidth'(retire_valid);

      if (record_beat) begin
        beat <= beat + 1'b1;
      end
      if (record_done) begin
        held[head] <= 1'b0;
        head       <= head + 1'b1;
      end
      if (push_valid) begin
        held[tail]    <= 1'b1;
        taken[tail]   <= 1'b0;
        retired[tail] <= 1'b0;
        invalid[tail] <= push_desc[PFD_D_INVALID];
        tag[tail]     <= push_desc[PFD_D_TAG+:PFD_TAG_W];
        tail          <= tail + 1'b1;
      end
      jobs <= jobs + CountWidth'(push_valid) - CountWidth'(record_done);

      status_stalled <= status_tvalid && !status_tready;
    end
  end

  // pfd_sch is offered the oldest job that is neither taken nor aborted, never another, and it is
  // offered in every cycle in which such a job is queued, from the cycle after its push
  always @* begin
    if (rst_n) begin
      offer_is_oldest :
      assert (!job_valid || (offer_exists &&
          job_desc[PFD_D_TAG+:PFD_TAG_W] == tag[offer_index] &&
          (job_desc[PFD_D_INVALID] || !invalid[offer_index])));
      offer_at_once : assert (job_valid == offer_exists);
    end
  end

  // exactly one record per accepted push, in push order, with the job's own fields
  logic record_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_due <= 1'b0;
    end else begin
      record_due <= held[head] && retired[head] && !status_tvalid;
    end
  end

  always @* begin
    if (rst_n) begin
      record_of_oldest : assert (!status_tvalid || (held[head] && retired[head]));
      record_word0 :
      assert (!(status_tvalid && beat == 2'd0) ||
          status_tdata[15:0] == {4'd0, code[head], tag[head]});
      record_last_beat : assert (!status_tvalid || status_tlast == (beat == 2'(RecordBeats - 1)));
      record_held : assert (!status_stalled || status_tvalid);
      record_starts : assert (!record_due || status_tvalid);
      occupancy : assert (count == jobs && record_sent == record_done);
    end
  end

  // induction strengthening, the queue registers follow the reference
  logic [  CountWidth-1:0] take_passed;

  assign take_passed = CountWidth'(u_dut.take_ptr_q - u_dut.head_q);

  // the take pointer sits after every taken job and before every job still to be offered, and
  // never past the newest job, also when it has passed all of a full queue
  logic take_order_ok;

  always @* begin
    take_order_ok = take_passed <= jobs;
    for (int index = 0; index < Depth; index++) begin
      if (held[index]) begin
        if (CountWidth'(PointerWidth'(PointerWidth'(index) - head)) < take_passed) begin
          take_order_ok = take_order_ok && (taken[index] || retired[index]);
        end else begin
          take_order_ok = take_order_ok && !taken[index];
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      pointers_in_step :
      assert (u_dut.head_q[PointerWidth-1:0] == head && u_dut.tail_q[PointerWidth-1:0] == tail &&
          CountWidth'(u_dut.tail_q - u_dut.head_q) == jobs && jobs <= CountWidth'(Depth) &&
          PointerWidth'(jobs) == PointerWidth'(tail - head));
      ring_in_step :
      assert (u_dut.ring_write_q == order_write &&
          u_dut.ring_read_q == order_read - PointerWidth'(retire_pending) &&
          u_dut.retire_q == retire_pending && order_count <= jobs &&
          PointerWidth'(order_count) == PointerWidth'(order_write - order_read));
      retire_in_step :
      assert (!retire_pending || (u_dut.retire_index == retire_index &&
          u_dut.retire_code_q == retire_pending_code && held[retire_index] && taken[retire_index] &&
          !retired[retire_index]));
      take_pointer_in_order : assert (take_order_ok);
      record_in_step :
      assert (u_dut.record_valid_q == (status_tvalid) && u_dut.record_beat_q == beat &&
          (u_dut.record_valid_q || beat == 2'd0));
      // an aborted job at the head is passed by the take pointer before its record can leave
      record_behind_take : assert (!status_tvalid || take_passed != '0);
    end
  end

  // the pending retirement sits before the list, and the list ends before the take pointer
  logic [CountWidth-1:0] pending_position;
  logic [CountWidth-1:0] first_position;
  logic [CountWidth-1:0] last_position;

  assign pending_position = CountWidth'(PointerWidth'(retire_index - head));
  assign first_position = CountWidth'(PointerWidth'(take_order[order_read] - head));
  assign last_position =
      CountWidth'(PointerWidth'(take_order[PointerWidth'(order_write - 1'b1)] - head));

  always @* begin
    if (rst_n) begin
      ring_pending_bound :
      assert (!retire_pending || (pending_position < take_passed &&
          (order_count == '0 || pending_position < first_position)));
      list_end_bound : assert (order_count == '0 || last_position < take_passed);
    end
  end

  // the offered entry is the one the pick finds
  always @* begin
    if (rst_n) begin
      offer_sound :
      assert (!offer_exists || (held[offer_index] && !taken[offer_index] && !retired[offer_index]));
      offer_at_pick : assert (!job_valid || offer_index == u_dut.job_index);
    end
  end

  for (genvar index = 0; index < Depth; index++) begin : g_entry
    logic [PointerWidth-1:0] position;
    logic [PointerWidth-1:0] ring_position;

    assign position = PointerWidth'(index) - head;
    assign ring_position = PointerWidth'(index) - order_read;

    // take order list slot [index]: its job lies before the job of the next slot, so the list is in
    // queue order and no job is listed twice
    localparam int NextIndex = (index + 1) % Depth;

    logic                    next_in_list;
    logic [  CountWidth-1:0] listed_position;
    logic [  CountWidth-1:0] next_position;

    assign next_in_list = CountWidth'(ring_position) + 1'b1 < order_count;
    assign listed_position = CountWidth'(PointerWidth'(take_order[index] - head));
    assign next_position = CountWidth'(PointerWidth'(take_order[NextIndex] - head));

    always @* begin
      if (rst_n) begin
        list_in_order : assert (!next_in_list || listed_position < next_position);
      end
    end

    always @* begin
      if (rst_n) begin
        entry_valid_in_step : assert (u_dut.entry_valid_q[index] == held[index]);
        entry_held :
        assert (held[index] == (CountWidth'(position) < jobs || jobs == CountWidth'(Depth)));
        entry_in_step :
        assert (!held[index] || (u_dut.entry_taken_q[index] == taken[index] &&
            u_dut.entry_retired_q[index] == retired[index] &&
            u_dut.entry_desc_q[index][PFD_D_TAG+:PFD_TAG_W] == tag[index] &&
            u_dut.entry_desc_q[index][PFD_D_INVALID] == invalid[index]));
        entry_code_in_step :
        assert (!(held[index] && retired[index]) || u_dut.entry_code_q[index] == code[index]);
        ring_entry_in_step :
        assert (!(CountWidth'(ring_position) < order_count ||
            order_count == CountWidth'(Depth)) || (u_dut.taken_ring_q[index] == take_order[index] &&
            held[take_order[index]] && taken[take_order[index]] && !retired[take_order[index]]));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (record_done && code[head] == CodeAborted && jobs == 5'd2);
      cover (record_done && taken[head] && jobs == 5'd2);
      cover (job_valid && jobs == 5'd3 && retired[head]);
      cover (job_valid && offer_index - u_dut.take_index == PointerWidth'(2));
    end
  end

endmodule
