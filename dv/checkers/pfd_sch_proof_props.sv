module pfd_sch_fail_props (
    input logic        clk,
    input logic        rst_n,
    input logic        est_take,
    input logic        est_take_slot,
    input logic        est_done,
    input logic        est_beat,
    input logic [ 1:0] est_slot_free,
    input logic        est_job_valid,
    input logic        est_job_owns,
    input logic        est_job_stop,
    input logic        pass_start,
    input logic        pass_busy,
    input logic [ 3:0] pass_ants,
    input logic [ 3:0] r_complete,
    input logic        busy_proc,
    input logic        proc_clear,
    input logic        parity_event,
    input logic        head_abort,
    input logic [ 3:0] head_code,
    input logic        progress,
    input logic [31:0] ctl_proc_timeout,
    input logic        head_finish,
    input logic [ 3:0] finish_code
);

  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeCrc = 4'd1;
  localparam logic [3:0] CodeAborted = 4'd3;
  localparam logic [3:0] CodeWatchdog = 4'd7;
  localparam logic [3:0] CodeParity = 4'd8;

  // neighbours of pfd_sch_seq and pfd_sch_jobs as the failure proof assumes them
  estimates_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_take |-> est_job_valid && !est_job_owns && est_slot_free[est_take_slot])
  else $error("%m: estimate slot %0d taken while not free or twice for a job", $sampled(est_take_slot));

  estimates_done_served :
  assert property (@(posedge clk) disable iff (!rst_n) est_done |-> est_job_valid)
  else $error("%m: estimates framer finished a job it does not serve");

  estimates_stop_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) est_job_stop |-> est_done && !est_take && !est_beat)
  else $error("%m: estimates framer did not finish a stopped job at once");

  logic first_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_q <= 1'b0;
    end else if (!busy_proc) begin
      first_pass_q <= 1'b0;
    end else if (pass_start) begin
      first_pass_q <= 1'b1;
    end
  end

  pass_ends_with_spectra :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_proc && !proc_clear && first_pass_q && !pass_busy |-> (r_complete & pass_ants) == pass_ants)
  else $error("%m: no pass runs while the spectra %b of antennas %b are not complete", $sampled(r_complete),
              $sampled(pass_ants));

  // processing watchdog, cycles without progress while a job is processed and not flushed
  logic [31:0] dog_limit;
  logic [31:0] dog_count;
  logic [31:0] dog_next;
  logic        dog_expire;
  logic        dog_active;

  always_comb begin
    dog_active = busy_proc && !proc_clear;
    if (!dog_active || progress || ctl_proc_timeout == '0 || ctl_proc_timeout != dog_limit) begin
      dog_next = '0;
    end else begin
      dog_next = (&dog_count) ? dog_count : dog_count + 1'b1;
    end
    dog_expire = dog_active && ctl_proc_timeout != '0 && dog_next == ctl_proc_timeout;
  end

  // first failure of the processed job
  logic       proc_failed;
  logic [3:0] proc_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dog_limit   <= '0;
      dog_count   <= '0;
      proc_failed <= 1'b0;
      proc_code   <= CodeOk;
    end else begin
      dog_limit <= ctl_proc_timeout;
      dog_count <= dog_next;
      if (!busy_proc) begin
        proc_failed <= 1'b0;
      end else if (!proc_failed && (parity_event || head_abort || dog_expire)) begin
        proc_failed <= 1'b1;
        proc_code   <= parity_event ? CodeParity : head_abort ? CodeAborted : CodeWatchdog;
      end
    end
  end

  // a processed job ends with the first failure seen before the cycle that finishes it, else OK or
  // CRC, and one that is not processed ends with the failure of its head code
  finish_first_failure :
  assert property (@(posedge clk) disable iff (!rst_n) head_finish && busy_proc |->
      (proc_failed ? finish_code == proc_code : (finish_code == CodeOk || finish_code == CodeCrc)))
  else $error("%m: processed job finished with code %0d, its first failure is %0d", $sampled(finish_code),
              $sampled(proc_failed ? proc_code : CodeOk));

  finish_unprocessed :
  assert property (@(posedge clk) disable iff (!rst_n) head_finish && !busy_proc |->
      finish_code == head_code && head_code != CodeOk)
  else $error("%m: unprocessed job finished with code %0d, head code %0d", $sampled(finish_code),
              $sampled(head_code));

  processed_job_failed :
  cover property (@(posedge clk) disable iff (!rst_n) head_finish && busy_proc && proc_failed);

endmodule

bind pfd_sch pfd_sch_fail_props u_fail_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .est_take        (est_take),
    .est_take_slot   (est_take_slot),
    .est_done        (est_done),
    .est_beat        (est_beat),
    .est_slot_free   (est_slot_free),
    .est_job_valid   (est_job_valid),
    .est_job_owns    (u_jobs.eslot_valid_q[u_jobs.est_index]),
    .est_job_stop    (est_job_stop),
    .pass_start      (pass_start),
    .pass_busy       (pass_busy),
    .pass_ants       (pass_ants),
    .r_complete      (r_complete),
    .busy_proc       (sch_busy_proc),
    .proc_clear      (proc_clear),
    .parity_event    (parity_event),
    .head_abort      (head_abort),
    .head_code       (head_code),
    .progress        (progress),
    .ctl_proc_timeout(ctl_proc_timeout),
    .head_finish     (head_finish),
    .finish_code     (finish_code)
);

// ownership of the R and Vbar words by the latest transform of their stream
module pfd_sch_buffers_props (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        fwd_push,
    input logic [ 3:0] fwd_push_stream,
    input logic        write_now,
    input logic [ 3:0] pend_stream,
    input logic [ 7:0] pend_word,
    input logic        pass_word_read,
    input logic [11:0] needed,
    input logic [ 7:0] pass_word,
    input logic        pass_busy,
    input logic [11:0] complete
);

  localparam int Streams = 12;
  localparam int Words = 256;

  logic [Words-1:0] written_q[Streams];
  logic [Streams-1:0] read_unwritten;

  always_comb begin
    for (int stream = 0; stream < Streams; stream++) begin
      read_unwritten[stream] = pass_word_read && needed[stream] && !written_q[stream][pass_word];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        written_q[stream] <= '0;
      end
    end else begin
      if (clear) begin
        for (int stream = 0; stream < Streams; stream++) begin
          written_q[stream] <= '0;
        end
      end else begin
        if (write_now) begin
          written_q[pend_stream][pend_word] <= 1'b1;
        end
        if (fwd_push) begin
          written_q[fwd_push_stream] <= '0;
        end
      end
    end
  end

  buffer_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !written_q[pend_stream][pend_word])
  else $error("%m: word %0d of stream %0d written twice for one transform", $sampled(pend_word),
              $sampled(pend_stream));

  buffer_written_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !complete[pend_stream])
  else $error("%m: stream %0d written after its transform completed", $sampled(pend_stream));

  buffer_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_word_read |-> read_unwritten == '0 && pass_busy)
  else $error("%m: pass read word %0d of streams %b before their transform wrote it", $sampled(pass_word),
              $sampled(read_unwritten));

endmodule

bind pfd_sch_spectra pfd_sch_buffers_props u_buffers_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .fwd_push       (fwd_push),
    .fwd_push_stream(fwd_push_stream),
    .write_now      (write_now),
    .pend_stream    (pend_stream_q),
    .pend_word      (pend_word_q),
    .pass_word_read (pass_word_read),
    .needed         (needed),
    .pass_word      (pass_word),
    .pass_busy      (pass_busy_q),
    .complete       (complete_q)
);

// ownership of Y by a pass and of each user's soft symbols by its latest gather
module pfd_sch_inverse_props (
    input logic         clk,
    input logic         rst_n,
    input logic         proc_clear,
    input logic         job_begin,
    input logic [  2:0] proc_state,
    input logic [  3:0] head_code,
    input logic [116:0] head_desc,
    input logic         pass_start,
    input logic [  7:0] next_running,
    input logic         y_valid,
    input logic [  9:0] y_pos,
    input logic         y_write,
    input logic         y_read,
    input logic [  8:0] y_read_addr,
    input logic [  2:0] y_read_user,
    input logic         inv_read_busy,
    input logic [  2:0] inv_stream_user,
    input logic         input_end,
    input logic         inv_valid,
    input logic         inv_last,
    input logic [  8:0] inv_addr,
    input logic [  2:0] out_user,
    input logic         gather_start,
    input logic [  2:0] gather_start_user,
    input logic         soft_start,
    input logic         gather_valid,
    input logic [  8:0] gather_addr,
    input logic         gather_last,
    input logic [  2:0] gather_user,
    input logic         soft_write,
    input logic         soft_read,
    input logic [  1:0] done_valid,
    input logic [  5:0] done_user
);

  localparam int Users = 8;
  localparam logic [3:0] CodeOk = 4'd0;
  localparam int DescUsers = 24;
  localparam int DescAnts = 32;
  localparam int DescUser0 = 44;
  localparam int DescUserWidth = 9;

  function automatic logic [2:0] lowest(input logic [Users-1:0] mask);
    lowest = '0;
    for (int user = Users - 1; user >= 0; user--) begin
      if (mask[user]) begin
        lowest = 3'(user);
      end
    end
  endfunction

  // the pass, the users that take Y in user order, the inverse engine and the gathers
  logic             y_open_q;
  logic [Users-1:0] readers_q;
  logic             stream_open_q;
  logic [      1:0] out_count_q;
  logic [      2:0] out_queue_q         [2];
  logic [Users-1:0] out_done_q;
  logic [      1:0] gather_count_q;
  logic [      1:0] gather_started_q;
  logic [      2:0] gather_queue_q      [2];
  logic [Users-1:0] handed_q;
  logic [Users-1:0] has_soft_q;
  logic [Users-1:0] owed_q;
  logic [Users-1:0] decided_q;
  logic [    511:0] y_written_q;
  logic [    255:0] soft_written_q      [Users];
  logic [    255:0] gather_seen_q;

  wire        [2:0] reader = lowest(readers_q);
  wire              output_end = inv_valid && inv_last;
  wire              gather_end = gather_valid && gather_last;
  wire              gather_word = gather_valid && gather_addr[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_open_q       <= 1'b0;
      readers_q      <= '0;
      stream_open_q  <= 1'b0;
      out_count_q    <= '0;
      out_done_q     <= '0;
      gather_count_q <= '0;
      gather_started_q <= '0;
      handed_q       <= '0;
      owed_q         <= '0;
      decided_q      <= '0;
      y_written_q    <= '0;
      gather_seen_q  <= '0;
    end else if (proc_clear) begin
      y_open_q       <= 1'b0;
      readers_q      <= '0;
      stream_open_q  <= 1'b0;
      out_count_q    <= '0;
      out_done_q     <= '0;
      gather_count_q <= '0;
      gather_started_q <= '0;
      handed_q       <= '0;
      owed_q         <= '0;
      decided_q      <= '0;
      y_written_q    <= '0;
      gather_seen_q  <= '0;
    end else begin
      if (job_begin) begin
        out_done_q <= '0;
        decided_q  <= '0;
      end
      if (pass_start) begin
        y_open_q      <= 1'b1;
        readers_q     <= next_running;
        stream_open_q <= 1'b1;
        out_done_q    <= '0;
        handed_q      <= '0;
        owed_q        <= next_running & has_soft_q;
        decided_q     <= '0;
        y_written_q   <= '0;
      end
      if (y_write) begin
        y_written_q[y_pos[9:1]] <= 1'b1;
      end
      if (y_valid && y_pos == 10'd1023) begin
        y_open_q <= 1'b0;
      end
      if (input_end) begin
        readers_q[reader] <= 1'b0;
        stream_open_q     <= 1'b0;
      end

      if (output_end) begin
        out_done_q[out_queue_q[0]] <= 1'b1;
        owed_q[out_queue_q[0]]     <= 1'b0;
        out_queue_q[0]             <= out_queue_q[1];
      end
      if (input_end) begin
        out_queue_q[1'(out_count_q - 2'(output_end))] <= reader;
      end
      out_count_q <= out_count_q + 2'(input_end) - 2'(output_end);

      if (gather_end) begin
        gather_queue_q[0] <= gather_queue_q[1];
        gather_seen_q     <= '0;
      end else if (gather_word) begin
        gather_seen_q[gather_addr[8:1]] <= 1'b1;
      end
      if (gather_start) begin
        gather_queue_q[1'(gather_count_q - 2'(gather_end))] <= gather_start_user;
        handed_q[gather_start_user] <= 1'b1;
      end
      gather_count_q <= gather_count_q + 2'(gather_start) - 2'(gather_end);
      gather_started_q <= gather_started_q + 2'(soft_start) - 2'(gather_end);

      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          decided_q[done_user[lane*3+:3]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_soft_q <= '0;
      for (int user = 0; user < Users; user++) begin
        soft_written_q[user] <= '0;
      end
    end else begin
      if (job_begin) begin
        has_soft_q <= '0;
      end else if (gather_start) begin
        has_soft_q[gather_start_user] <= 1'b1;
      end
      if (soft_write) begin
        soft_written_q[gather_user][gather_addr[8:1]] <= 1'b1;
      end
      if (gather_start) begin
        soft_written_q[gather_start_user] <= '0;
      end
    end
  end

  logic [Users-1:0] caps_ok;

  always_comb begin
    for (int user = 0; user < Users; user++) begin
      caps_ok[user] = !head_desc[DescUsers+user] ||
          (head_desc[DescUser0+user*DescUserWidth+:4] >= 4'd1 &&
          head_desc[DescUser0+user*DescUserWidth+:4] <= 4'd8);
    end
  end

  // neighbours of the sequencer and the buffers as the Y and soft-symbol proofs assume them
  inverse_job_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_begin && head_code == CodeOk |->
      head_desc[DescUsers+:Users] != '0 && head_desc[DescAnts+:4] != '0 && caps_ok == '1)
  else $error("%m: valid job without a user, an antenna or a cap of 1 to 8");

  inverse_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) proc_state != 3'd0 && proc_state != 3'd4 |->
      $stable(head_desc))
  else $error("%m: head descriptor changed before the job finished");

  combiner_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid |-> y_open_q)
  else $error("%m: Y position %0d outside a pass", $sampled(y_pos));

  combiner_once :
  assert property (@(posedge clk) disable iff (!rst_n) y_write |-> !y_written_q[y_pos[9:1]])
  else $error("%m: Y word %0d written twice in a pass", $sampled(y_pos[9:1]));

  combiner_last_last :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid && y_pos == 10'd1023 |-> &y_written_q[510:0])
  else $error("%m: last Y position before every other word was written");

  inverse_output_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid |-> out_count_q != '0)
  else $error("%m: inverse output without an ended input");

  gather_beat_handed :
  assert property (@(posedge clk) disable iff (!rst_n) gather_valid |-> gather_count_q != '0 &&
      gather_started_q != '0)
  else $error("%m: gather beat without a gather handed out and started in the forward engine");

  gather_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) gather_word |-> !gather_seen_q[gather_addr[8:1]])
  else $error("%m: gather word %0d twice in a gather", $sampled(gather_addr[8:1]));

  gather_last_last :
  assert property (@(posedge clk) disable iff (!rst_n) gather_end |-> &gather_seen_q[254:0])
  else $error("%m: last gather beat before every other word");

  no_gather_during_combiner :
  assert property (@(posedge clk) disable iff (!rst_n) y_valid |-> gather_count_q == '0)
  else $error("%m: gather in flight while Y comes out of the combiner");

  decision_in_iteration :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid != '0 |-> proc_state == 3'd2)
  else $error("%m: decision outside the iterations of a job");

  decision_after_output :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid[0] |->
      out_done_q[done_user[2:0]] && !decided_q[done_user[2:0]])
  else $error("%m: lane 0 decision for user %0d before its inverse output or twice", $sampled(done_user[2:0]));

  decision_after_output_lane1 :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid[1] |->
      out_done_q[done_user[5:3]] && !decided_q[done_user[5:3]] &&
      (!done_valid[0] || done_user[5:3] != done_user[2:0]))
  else $error("%m: lane 1 decision for user %0d before its inverse output or twice", $sampled(done_user[5:3]));

  // Y: owned by a pass until each of its users has taken its input, written only by that pass before
  // any read, read by the users of the pass in user order after the pass wrote the word
  y_released_before_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> readers_q == '0 && !y_open_q && !inv_read_busy)
  else $error("%m: pass started while Y of the previous pass is still read by users %b", $sampled(readers_q));

  y_written_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) y_write |-> stream_open_q && !inv_read_busy)
  else $error("%m: Y written while it is read");

  y_stream_of_owner :
  assert property (@(posedge clk) disable iff (!rst_n) y_write |-> inv_stream_user == reader)
  else $error("%m: stream for user %0d, the pass's first user is %0d", $sampled(inv_stream_user), $sampled(reader));

  y_read_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) y_read |->
      !stream_open_q && readers_q != '0 && y_read_user == reader)
  else $error("%m: Y read for user %0d, the next user of the pass is %0d", $sampled(y_read_user), $sampled(reader));

  y_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) y_read |-> y_written_q[y_read_addr])
  else $error("%m: Y word %0d read before the pass wrote it", $sampled(y_read_addr));

  inverse_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) input_end |-> out_count_q != 2'd2 || output_end)
  else $error("%m: third inverse transform pending");

  inverse_output_user :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid |-> out_user == out_queue_q[0])
  else $error("%m: inverse output taken as user %0d, it is user %0d's", $sampled(out_user), $sampled(out_queue_q[0]));

  // soft symbols: written by the gather handed out for the user, read by the next time pass of the
  // user after they were written, and released before the next gather of the user
  soft_written_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) soft_write |-> gather_count_q != '0 &&
      gather_user == gather_queue_q[0])
  else $error("%m: soft symbols written for user %0d, the gather is user %0d's", $sampled(gather_user),
              $sampled(gather_queue_q[0]));

  soft_read_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid |-> soft_read == has_soft_q[out_queue_q[0]])
  else $error("%m: time pass read of user %0d's soft symbols %0d, expected %0d", $sampled(out_queue_q[0]),
              $sampled(soft_read), $sampled(has_soft_q[out_queue_q[0]]));

  soft_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) soft_read |-> soft_written_q[out_user][inv_addr[8:1]])
  else $error("%m: soft symbols %0d of user %0d read before the gather wrote them", $sampled(inv_addr[8:1]),
              $sampled(out_user));

  soft_released_before_gather :
  assert property (@(posedge clk) disable iff (!rst_n) gather_start |->
      !owed_q[gather_start_user] && !handed_q[gather_start_user])
  else $error("%m: gather of user %0d handed out before the time pass read its soft symbols, or twice",
              $sampled(gather_start_user));

  gather_room :
  assert property (@(posedge clk) disable iff (!rst_n) gather_start |-> gather_count_q != 2'd2 || gather_end)
  else $error("%m: third gather handed out");

  // reads checked, reported at the end of the run
  int unsigned y_reads;
  int unsigned soft_reads;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      y_reads    <= y_reads + y_read;
      soft_reads <= soft_reads + soft_read;
    end
  end

  final $display("%m: %0d Y reads and %0d soft-symbol reads checked", y_reads, soft_reads);

  y_read_seen :
  cover property (@(posedge clk) disable iff (!rst_n) y_read && y_read_addr == 9'd511 && y_written_q[511]);

  soft_read_seen :
  cover property (@(posedge clk) disable iff (!rst_n) soft_read && soft_written_q[out_user][inv_addr[8:1]]);

endmodule

bind pfd_sch pfd_sch_inverse_props u_inverse_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .proc_clear       (proc_clear),
    .job_begin        (u_seq.job_begin),
    .proc_state       (u_seq.proc_q),
    .head_code        (head_code),
    .head_desc        (head_desc),
    .pass_start       (pass_start),
    .next_running     (u_seq.next_running),
    .y_valid          (y_valid),
    .y_pos            (ic_y_pos),
    .y_write          (u_buf.u_ybuf.y_write),
    .y_read           (u_buf.u_ybuf.read_issue),
    .y_read_addr      (u_buf.u_ybuf.read_addr_q),
    .y_read_user      (u_buf.u_ybuf.read_user_q),
    .inv_read_busy    (inv_read_busy),
    .inv_stream_user  (inv_stream_user),
    .input_end        (u_buf.u_ybuf.send_last),
    .inv_valid        (inv_valid),
    .inv_last         (fft_inv_last),
    .inv_addr         (fft_inv_addr),
    .out_user         (u_buf.out_user),
    .gather_start     (sch_gather_start),
    .gather_start_user(sch_gather_user),
    .soft_start       (sch_fwd_start && sch_fwd_src),
    .gather_valid     (gather_valid),
    .gather_addr      (ilv_gather_addr),
    .gather_last      (ilv_gather_last),
    .gather_user      (gather_user),
    .soft_write       (u_buf.u_soft.gather_write),
    .soft_read        (u_buf.u_soft.tz_read),
    .done_valid       (done_valid),
    .done_user        (dec_done_user)
);
