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
