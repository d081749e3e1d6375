module pfd_sch_buffers_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input logic         fwd_push,
    input logic [  3:0] fwd_push_stream,
    input logic         fft_fwd_valid,
    input logic [  8:0] fft_fwd_addr,
    input logic [ 63:0] fft_fwd_data,
    input logic         fft_fwd_last,
    input logic         pass_start,
    input logic [  7:0] pass_users,
    input logic [  3:0] pass_ants,
    input logic [  7:0] pass_fb,
    input logic         pass_eslot,
    input logic [767:0] est_rd_h,
    input logic [  3:0] watch_stream,
    input logic [  7:0] watch_word
);

  `include "pfd_defs.vh"

  localparam int Streams = PFD_NA + PFD_NU;
  localparam logic [8:0] LastBeat = 9'd511;

  // the first step is in reset, later resets may come at any step
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  // unit under proof
  logic [     PFD_NA-1:0] r_complete;
  logic                   pass_busy;
  logic                   est_rd_en;
  logic                   est_rd_slot;
  logic [            9:0] est_rd_addr;
  logic                   sch_pass_valid;
  logic [            9:0] sch_pass_pos;
  logic                   sch_pass_first;
  logic                   sch_pass_last;
  logic [PFD_H_BUS_W-1:0] sch_pass_h;
  logic [PFD_R_BUS_W-1:0] sch_pass_r;
  logic [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  logic                   perr;

  pfd_sch_spectra u_spectra (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .fwd_push       (fwd_push),
      .fwd_push_stream(fwd_push_stream),
      .fft_fwd_valid  (fft_fwd_valid),
      .fft_fwd_addr   (fft_fwd_addr),
      .fft_fwd_data   (fft_fwd_data),
      .fft_fwd_last   (fft_fwd_last),
      .r_complete     (r_complete),
      .pass_start     (pass_start),
      .pass_users     (pass_users),
      .pass_ants      (pass_ants),
      .pass_fb        (pass_fb),
      .pass_eslot     (pass_eslot),
      .pass_busy      (pass_busy),
      .est_rd_en      (est_rd_en),
      .est_rd_slot    (est_rd_slot),
      .est_rd_addr    (est_rd_addr),
      .est_rd_h       (est_rd_h),
      .sch_pass_valid (sch_pass_valid),
      .sch_pass_pos   (sch_pass_pos),
      .sch_pass_first (sch_pass_first),
      .sch_pass_last  (sch_pass_last),
      .sch_pass_h     (sch_pass_h),
      .sch_pass_r     (sch_pass_r),
      .sch_pass_vbar  (sch_pass_vbar),
      .perr           (perr)
  );

  // forward engine: transforms started and not yet out, the one coming out and its next beat
  logic [2:0] waiting_q;
  logic running_q;
  logic [8:0] next_beat_q;
  logic [3:0] latest_stream_q;
  logic [Streams-1:0] pass_reads_q;
  logic [Streams-1:0] started_q;
  logic [3:0] pass_latest_q;

  wire [3:0] latest_stream = fwd_push ? fwd_push_stream : latest_stream_q;
  wire [Streams-1:0] start_reads = {pass_fb, pass_ants};

  // a flush drops the transform coming out and pops one waiting transform a cycle
  wire clear_pop = clear && u_spectra.fwd_queue_valid;
  logic cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q       <= '0;
      running_q       <= 1'b0;
      next_beat_q     <= '0;
      latest_stream_q <= '0;
      pass_reads_q    <= '0;
      started_q       <= '0;
      pass_latest_q   <= '0;
      cleared_q       <= 1'b0;
    end else begin
      waiting_q <= waiting_q + 3'(fwd_push) - 3'(fft_fwd_valid && !running_q) -
          3'(clear_pop && !running_q);
      if (clear) begin
        running_q   <= 1'b0;
        next_beat_q <= '0;
        cleared_q   <= 1'b1;
      end else if (fft_fwd_valid) begin
        running_q   <= fft_fwd_addr != LastBeat;
        next_beat_q <= fft_fwd_addr + 1'b1;
      end
      if (fwd_push) begin
        latest_stream_q <= fwd_push_stream;
      end
      if (pass_start) begin
        pass_reads_q  <= {pass_fb, pass_ants};
        pass_latest_q <= latest_stream;
      end
      if ((fft_fwd_valid && fft_fwd_last) || clear_pop) begin
        started_q[u_spectra.fwd_stream] <= 1'b0;
      end
      if (fwd_push) begin
        started_q[fwd_push_stream] <= 1'b1;
      end
    end
  end

  // what the rest of the block guarantees at these ports
  always @* begin
    if (first_step) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      // nothing is started or comes out during a flush
      if (clear) begin
        assume (!fwd_push && !fft_fwd_valid && !pass_start);
      end

      // a transform leaves as 512 consecutive beats, for a transform that was started
      if (running_q && !clear) begin
        assume (fft_fwd_valid && fft_fwd_addr == next_beat_q);
      end else if (fft_fwd_valid) begin
        assume (fft_fwd_addr == '0 && waiting_q != '0);
      end
      if (fft_fwd_valid) begin
        assume (fft_fwd_last == (fft_fwd_addr == LastBeat));
      end
      // a stream gets a new transform only after the previous one is in its buffer
      if (fwd_push) begin
        assume (fwd_push_stream < 4'(Streams));
        assume (u_spectra.fwd_queue_ready);
        assume (!started_q[fwd_push_stream]);
        assume (!(u_spectra.pend_valid_q && u_spectra.pend_stream_q == fwd_push_stream));
      end

      // a pass starts while idle, before the output of the last started transform, which it reads
      if (pass_start) begin
        assume (!pass_busy);
        assume (waiting_q != '0 || fwd_push);
        assume (start_reads[latest_stream]);
      end

      // no transform is started for a stream that the running pass reads
      if (fwd_push && pass_busy) begin
        assume (!pass_reads_q[fwd_push_stream]);
      end
    end
  end

  // strengthening: the pass reads the stream of its last transform at most as fast as the forward
  // engine writes it
  wire [1:0] read_ptr = u_spectra.u_fwd_queue.read_ptr_q;
  wire [2:0] count = u_spectra.u_fwd_queue.count_q;
  wire [3:0] head = u_spectra.fwd_stream;
  wire [8:0] written = u_spectra.written_count_q;
  wire [3:0] writer = u_spectra.written_stream_q;
  wire [Streams-1:0] complete = u_spectra.complete_q;
  wire pend_valid = u_spectra.pend_valid_q;
  wire [3:0] pend_stream = u_spectra.pend_stream_q;
  wire [7:0] pend_word = u_spectra.pend_word_q;
  wire busy = u_spectra.pass_busy_q;
  wire gap = u_spectra.pass_gap_q;
  wire [9:0] position = u_spectra.pass_pos_q;
  wire [7:0] delivered = 8'(next_beat_q >> 1);

  logic [3:0] entry[4];
  logic [Streams-1:0] queued;
  logic [Streams-1:0] waiting_streams;
  logic [3:0] queued_count;

  always @* begin
    queued = '0;
    waiting_streams = '0;
    for (int k = 0; k < 4; k++) begin
      entry[k] = u_spectra.u_fwd_queue.mem[2'(read_ptr + 2'(k))];
      if (3'(k) < count) begin
        queued[entry[k]] = 1'b1;
        if (k != 0 || !running_q) begin
          waiting_streams[entry[k]] = 1'b1;
        end
      end
    end
    queued_count = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      queued_count = queued_count + 4'(started_q[stream]);
    end
  end

  // place of the pass's last transform in the queue, and streams that the pass reads behind it
  logic [2:0] latest_place;
  logic others_behind;

  always @* begin
    latest_place = 3'd4;
    for (int k = 3; k >= 0; k--) begin
      if (3'(k) < count && entry[k] == pass_latest_q) begin
        latest_place = 3'(k);
      end
    end
    others_behind = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (3'(k) < count && entry[k] != pass_latest_q && pass_reads_q[entry[k]] && 3'(k) > latest_place) begin
        others_behind = 1'b1;
      end
    end
  end

  // another stream that the pass reads, neither complete nor started, holds it at position 0 for good
  wire [Streams-1:0] others = pass_reads_q & ~(Streams'(1) << pass_latest_q);
  wire stuck = (others & ~complete & ~started_q) != '0;

  always @* begin
    if (!first_step) begin
      assert (written <= 9'd256);

      // queue and trackers
      assert (count <= 3'd4);
      assert (!u_spectra.u_fwd_queue.in_ready_q || count != 3'd4);
      assert (u_spectra.u_fwd_queue.out_valid_q == (count != 3'd0));
      assert (u_spectra.u_fwd_queue.write_ptr_q == 2'(read_ptr + 2'(count)));
      assert (4'(count) == 4'(waiting_q) + 4'(running_q));
      assert (queued == started_q);
      assert (queued_count == 4'(count));
      assert (count == '0 || latest_stream_q == entry[2'(count - 3'd1)]);
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < count) begin
          assert (entry[k] < 4'(Streams));
        end
      end
      assert (running_q == (next_beat_q != '0));
      assert (latest_stream_q < 4'(Streams) && pass_latest_q < 4'(Streams) && writer < 4'(Streams));
      assert (!pend_valid || pend_stream < 4'(Streams));
      assert (pass_reads_q == {u_spectra.pass_fb_q, u_spectra.pass_ants_q});

      // the write register and the written count against the beats
      if (running_q && !next_beat_q[0]) begin
        assert (pend_valid && pend_stream == head && pend_word == delivered - 8'd1);
      end
      if (running_q && next_beat_q[0] && next_beat_q != 9'd1 && pend_valid) begin
        assert (pend_stream == head && pend_word == delivered - 8'd1 && gap);
      end
      if ((!running_q || next_beat_q == 9'd1) && pend_valid) begin
        assert (pend_word == 8'd255 && writer == pend_stream && written == 9'd255);
        assert (!complete[pend_stream] && !queued[pend_stream]);
      end
      if (running_q) begin
        assert (!complete[head]);
        if (delivered - 8'(pend_valid && pend_stream == head) != '0) begin
          assert (writer == head && written == 9'(delivered - 8'(pend_valid && pend_stream == head)));
        end else begin
          assert (writer != head || written == '0);
        end
      end
      for (int stream = 0; stream < Streams; stream++) begin
        if (waiting_streams[stream]) begin
          assert (!complete[stream] && (writer != 4'(stream) || written == '0));
        end
      end

      // the pass against the stream of its last transform
      if (busy) begin
        assert (pass_reads_q[pass_latest_q]);
        assert (!others_behind);
        if (position == '0) begin
          assert (!gap);
          if (!stuck) begin
            assert (waiting_streams[pass_latest_q] ||
                (running_q && head == pass_latest_q && (writer != pass_latest_q || written <= 9'd1)));
          end
        end else begin
          assert ((others & ~complete) == '0);
          if (running_q && head == pass_latest_q) begin
            assert (12'(position) * 12'd2 + 12'd2 <= 12'(next_beat_q));
            assert (12'(position) * 12'd2 + 12'd2 != 12'(next_beat_q) || gap);
          end else if (!complete[pass_latest_q]) begin
            assert (pend_valid && pend_stream == pass_latest_q && position <= 10'd256);
          end
        end
      end
    end
  end


  // one word of one stream, chosen freely and held, and whether the latest transform of the stream
  // has written it
  logic [3:0] watch_stream_q;
  logic [7:0] watch_word_q;
  logic word_written_q;

  always @(posedge clk) begin
    watch_stream_q <= watch_stream;
    watch_word_q   <= watch_word;
  end

  wire watch_write = u_spectra.write_now && u_spectra.pend_stream_q == watch_stream &&
      u_spectra.pend_word_q == watch_word;
  wire watch_read = u_spectra.pass_word_read && u_spectra.needed[watch_stream] &&
      u_spectra.pass_word == watch_word;

  always @* begin
    assume (watch_stream < 4'(Streams));
    assume (first_step || (watch_stream == watch_stream_q && watch_word == watch_word_q));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_written_q <= 1'b0;
    end else if (clear || (fwd_push && fwd_push_stream == watch_stream)) begin
      word_written_q <= 1'b0;
    end else if (watch_write) begin
      word_written_q <= 1'b1;
    end
  end

  // a word is written once by the transform that owns the stream, and the pass reads it only after
  // that write and before the next transform of the stream takes the stream over
  always @* begin
    if (!first_step) begin
      written_once : assert (!watch_write || !word_written_q);
      written_while_owned : assert (!watch_write || !complete[watch_stream]);
      read_after_write : assert (!watch_read || word_written_q);
      read_by_pass : assert (!watch_read || busy);
      writer_in_step :
      assert ((running_q && head == writer) || (pend_valid && pend_stream == writer) || written == '0 ||
          (written == 9'd256 && complete[writer]));
      written_in_step :
      assert (word_written_q == (complete[watch_stream] ||
          (writer == watch_stream && written > 9'(watch_word))));
    end
  end

  always @* begin
    if (!first_step) begin
      cover (u_spectra.pass_word_read && position == 10'd4 && running_q && head == pass_latest_q);
      cover (watch_read && watch_word == 8'd1 && running_q && head == watch_stream);
      cover (watch_read && cleared_q && word_written_q);
    end
  end

endmodule
