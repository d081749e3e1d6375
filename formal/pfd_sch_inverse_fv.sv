module pfd_sch_inverse_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         head_ready,
    input logic [  3:0] head_code,
    input logic [116:0] head_desc,
    input logic         head_abort,
    input logic         head_retired,
    input logic         fft_fwd_idle,
    input logic [  3:0] r_complete,
    input logic         pass_busy,
    input logic         slv_out_valid,
    input logic [  2:0] slv_out_clamps,
    input logic         slv_q0_valid,
    input logic [  7:0] slv_q0_zero,
    input logic         ic_sh_valid,
    input logic         ic_y_valid,
    input logic [  9:0] ic_y_pos,
    input logic         ilv_assign_ready,
    input logic [  1:0] map_var_valid,
    input logic [  5:0] map_var_user,
    input logic         ilv_gather_valid,
    input logic [  8:0] ilv_gather_addr,
    input logic         ilv_gather_last,
    input logic [  1:0] dec_done_valid,
    input logic [  5:0] dec_done_user,
    input logic [  1:0] dec_done_crc,
    input logic         fft_inv_valid,
    input logic [  8:0] fft_inv_addr,
    input logic         fft_inv_last,
    input logic         dec_bits_idle,
    input logic         parity_event,
    input logic [  1:0] ctl_proc_timeout,
    input logic         progress,
    input logic [  8:0] watch_y_word,
    input logic [  2:0] watch_user,
    input logic [  7:0] watch_soft_word
);

  `include "pfd_defs.vh"

  localparam int Users = PFD_NU;
  localparam logic [2:0] ProcIdle = 3'd0;
  localparam logic [2:0] ProcFront = 3'd1;
  localparam logic [2:0] ProcIter = 3'd2;
  localparam logic [2:0] ProcDrain = 3'd3;
  localparam logic [2:0] ProcDone = 3'd4;
  localparam logic [2:0] ProcHalt = 3'd5;
  localparam logic [2:0] ProcFlush = 3'd6;
  localparam logic [2:0] FeedIdle = 3'd0;
  localparam logic [2:0] FeedFirst = 3'd1;
  localparam logic [2:0] FeedHold = 3'd2;
  localparam logic [2:0] FeedNext = 3'd3;
  localparam logic [2:0] FeedAssign = 3'd4;
  localparam logic [2:0] FeedStart = 3'd5;
  localparam logic [2:0] FeedDone = 3'd6;
  localparam logic [9:0] LastPos = 10'd1023;

  function automatic logic [2:0] lowest(input logic [Users-1:0] mask);
    lowest = '0;
    for (int user = Users - 1; user >= 0; user--) begin
      if (mask[user]) begin
        lowest = 3'(user);
      end
    end
  endfunction

  // the first step is in reset, later resets may come at any step
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  // inputs of the processing path, masked during a flush as pfd_sch does
  logic                    proc_clear;
  wire                     proc_open = !proc_clear;
  wire                     q0_valid = slv_q0_valid && proc_open;
  wire                     out_valid = slv_out_valid && proc_open;
  wire                     sh_valid = ic_sh_valid && proc_open;
  wire                     y_valid = ic_y_valid && proc_open;
  wire                     inv_valid = fft_inv_valid && proc_open;
  wire                     assign_ready = ilv_assign_ready && proc_open;
  wire  [             1:0] var_valid = map_var_valid & {2{proc_open}};
  wire                     gather_valid = ilv_gather_valid && proc_open;
  wire  [             1:0] done_valid = dec_done_valid & {2{proc_open}};

  // a gain is zero or not, which decides a release
  logic [PFD_Q0_BUS_W-1:0] slv_q0;

  always @* begin
    for (int user = 0; user < Users; user++) begin
      slv_q0[user*PFD_GAIN_W+:PFD_GAIN_W] = PFD_GAIN_W'(!slv_q0_zero[user]);
    end
  end

  // units under proof, connected as in pfd_sch
  logic                     head_slot_release;
  logic                     head_finish;
  logic [              3:0] finish_code;
  logic [        Users-1:0] finish_crc;
  logic [             31:0] finish_iters;
  logic [             15:0] finish_pivots;
  logic                     sch_fwd_start;
  logic                     sch_fwd_src;
  logic                     sch_fwd_slot;
  logic [              1:0] sch_fwd_ant;
  logic [              3:0] sch_fwd_shift;
  logic [              3:0] fwd_push_stream;
  logic                     pass_start;
  logic [        Users-1:0] pass_users;
  logic [       PFD_NA-1:0] pass_ants;
  logic [        Users-1:0] pass_fb;
  logic [        Users-1:0] sch_pass_users;
  logic [       PFD_NA-1:0] sch_pass_ants;
  logic [     PFD_N0_W-1:0] sch_pass_n0;
  logic [PFD_VAR_BUS_W-1:0] sch_pass_var;
  logic [        Users-1:0] sch_pass_fb;
  logic [     PFD_EH_W-1:0] sch_pass_eh;
  logic [              3:0] sch_pass_s;
  logic [      Users*4-1:0] sch_pass_sv;
  logic [              2:0] inv_stream_user;
  logic                     inv_hold;
  logic                     inv_hold_release;
  logic                     inv_read_start;
  logic [              2:0] inv_read_user;
  logic                     inv_read_busy;
  logic                     inv_last_ok;
  logic [ PFD_SH_BUS_W-1:0] sh_bus;
  logic [ PFD_Q0_BUS_W-1:0] q0_bus;
  logic [        Users-1:0] fb;
  logic                     sch_ctx_valid;
  logic [              2:0] sch_ctx_user;
  logic                     sch_ctx_mode;
  logic [   PFD_GAIN_W-1:0] sch_ctx_q0;
  logic [    PFD_VAR_W-1:0] sch_ctx_var;
  logic [  PFD_SHIFT_W-1:0] sch_ctx_sh;
  logic                     sch_assign_valid;
  logic [              2:0] sch_assign_user;
  logic                     sch_assign_lane;
  logic [              3:0] sch_assign_bank;
  logic                     sch_assign_mode;
  logic                     sch_gather_start;
  logic [              2:0] sch_gather_user;
  logic [              2:0] gather_user;
  logic [              1:0] sch_rel_valid;
  logic [              1:0] sch_rel_send;
  logic [ 2*PFD_BITS_W-1:0] sch_rel_header;
  logic                     sch_dec_drop;
  logic                     sch_flush;
  logic                     busy_proc;

  pfd_sch_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .head_valid       (1'b1),
      .head_ready       (head_ready),
      .head_code        (head_code),
      .head_desc        (head_desc),
      .head_sslot       (1'b0),
      .head_eslot       (1'b0),
      .head_shift       (4'd0),
      .head_abort       (head_abort),
      .head_retired     (head_retired),
      .head_slot_release(head_slot_release),
      .head_finish      (head_finish),
      .finish_code      (finish_code),
      .finish_crc       (finish_crc),
      .finish_iters     (finish_iters),
      .finish_pivots    (finish_pivots),
      .slot_n0          ('0),
      .slot_eh          ('0),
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
      .slv_out_valid    (out_valid),
      .slv_out_clamps   (slv_out_clamps),
      .slv_q0_valid     (q0_valid),
      .slv_q0           (slv_q0),
      .ic_sh_valid      (sh_valid),
      .ic_sh            ('0),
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
      .ilv_assign_ready (assign_ready),
      .map_var_valid    (var_valid),
      .map_var_user     (map_var_user),
      .map_var          ('0),
      .map_sv_peak      ('0),
      .sch_gather_start (sch_gather_start),
      .sch_gather_user  (sch_gather_user),
      .gather_user      (gather_user),
      .ilv_gather_valid (gather_valid),
      .ilv_gather_last  (ilv_gather_last),
      .dec_done_valid   (done_valid),
      .dec_done_user    (dec_done_user),
      .dec_done_crc     (dec_done_crc),
      .sch_rel_valid    (sch_rel_valid),
      .sch_rel_send     (sch_rel_send),
      .sch_rel_header   (sch_rel_header),
      .dec_bits_idle    (dec_bits_idle),
      .parity_event     (parity_event && proc_open),
      .ctl_proc_timeout (32'(ctl_proc_timeout)),
      .progress         (progress),
      .sch_dec_drop     (sch_dec_drop),
      .sch_flush        (sch_flush),
      .proc_clear       (proc_clear),
      .busy_proc        (busy_proc)
  );

  logic                   sch_inv_valid;
  logic [PFD_YPAIR_W-1:0] sch_inv_data;
  logic                   sch_inv_last;
  logic [PFD_SHIFT_W-1:0] sch_inv_sh;
  logic [            2:0] out_user;
  logic                   y_perr;

  pfd_sch_ybuf u_ybuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (proc_clear),
      .ic_y_valid      (y_valid),
      .ic_y_pos        (ic_y_pos),
      .ic_y_data       ('0),
      .inv_stream_user (inv_stream_user),
      .inv_hold        (inv_hold),
      .inv_hold_release(inv_hold_release),
      .inv_read_start  (inv_read_start),
      .inv_read_user   (inv_read_user),
      .inv_read_busy   (inv_read_busy),
      .inv_last_ok     (inv_last_ok),
      .sh_bus          (sh_bus),
      .sch_inv_valid   (sch_inv_valid),
      .sch_inv_data    (sch_inv_data),
      .sch_inv_last    (sch_inv_last),
      .sch_inv_sh      (sch_inv_sh),
      .fft_inv_valid   (inv_valid),
      .fft_inv_addr    (fft_inv_addr),
      .fft_inv_last    (fft_inv_last),
      .out_user        (out_user),
      .perr            (y_perr)
  );

  logic                   sch_tz_valid;
  logic [            8:0] sch_tz_addr;
  logic [            2:0] sch_tz_user;
  logic [ PFD_PAIR_W-1:0] sch_tz_z;
  logic [ PFD_PAIR_W-1:0] sch_tz_vbar;
  logic [ PFD_GAIN_W-1:0] sch_tz_q0;
  logic [PFD_SHIFT_W-1:0] sch_tz_sh;
  logic                   sch_tz_last;
  logic                   soft_perr;

  pfd_sch_soft u_soft (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (proc_clear),
      .q0_bus          (q0_bus),
      .sh_bus          (sh_bus),
      .fb              (fb),
      .fft_inv_valid   (inv_valid),
      .fft_inv_addr    (fft_inv_addr),
      .fft_inv_data    ('0),
      .fft_inv_last    (fft_inv_last),
      .out_user        (out_user),
      .sch_tz_valid    (sch_tz_valid),
      .sch_tz_addr     (sch_tz_addr),
      .sch_tz_user     (sch_tz_user),
      .sch_tz_z        (sch_tz_z),
      .sch_tz_vbar     (sch_tz_vbar),
      .sch_tz_q0       (sch_tz_q0),
      .sch_tz_sh       (sch_tz_sh),
      .sch_tz_last     (sch_tz_last),
      .ilv_gather_valid(gather_valid),
      .ilv_gather_addr (ilv_gather_addr),
      .ilv_gather_data ('0),
      .gather_user     (gather_user),
      .perr            (soft_perr)
  );

  // reference of the pass: the combiner's output and the users that take Y, in user order. A user's
  // input ends when its last beat is sent to the inverse engine.
  wire              job_begin = u_seq.job_begin;
  logic             y_open_q;
  logic [Users-1:0] readers_q;
  logic             stream_open_q;
  wire  [      2:0] reader = lowest(readers_q);
  wire              input_end = u_ybuf.send_last;

  // inverse engine: users of the transforms whose input has ended, oldest first
  logic [      1:0] out_count_q;
  logic [      2:0] out_queue_q                                  [2];
  logic [Users-1:0] out_done_q;
  wire              output_end = inv_valid && fft_inv_last;

  // gathers handed to pfd_ilv, oldest first, and how many of them the forward engine has started
  logic [      1:0] gather_started_q;
  logic [      1:0] gather_count_q;
  logic [      2:0] gather_queue_q                               [2];
  wire              gather_end = gather_valid && ilv_gather_last;

  // users gathered in this pass and in this job, and users whose soft symbols the time pass of this
  // pass has still to read
  logic [Users-1:0] handed_q;
  logic [Users-1:0] has_soft_q;
  logic [Users-1:0] owed_q;
  logic [Users-1:0] decided_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_open_q         <= 1'b0;
      readers_q        <= '0;
      stream_open_q    <= 1'b0;
      out_count_q      <= '0;
      out_done_q       <= '0;
      gather_count_q   <= '0;
      gather_started_q <= '0;
      handed_q         <= '0;
      owed_q           <= '0;
      decided_q        <= '0;
    end else if (proc_clear) begin
      y_open_q         <= 1'b0;
      readers_q        <= '0;
      stream_open_q    <= 1'b0;
      out_count_q      <= '0;
      out_done_q       <= '0;
      gather_count_q   <= '0;
      gather_started_q <= '0;
      handed_q         <= '0;
      owed_q           <= '0;
      decided_q        <= '0;
    end else begin
      if (job_begin) begin
        out_done_q <= '0;
        decided_q  <= '0;
      end
      if (pass_start) begin
        y_open_q      <= 1'b1;
        readers_q     <= u_seq.next_running;
        stream_open_q <= 1'b1;
        out_done_q    <= '0;
        handed_q      <= '0;
        owed_q        <= u_seq.next_running & has_soft_q;
        decided_q     <= '0;
      end
      if (y_valid && ic_y_pos == LastPos) begin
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
        out_queue_q[2'(out_count_q-2'(output_end))] <= reader;
      end
      out_count_q <= out_count_q + 2'(input_end) - 2'(output_end);

      if (gather_end) begin
        gather_queue_q[0] <= gather_queue_q[1];
      end
      if (sch_gather_start) begin
        gather_queue_q[2'(gather_count_q-2'(gather_end))] <= sch_gather_user;
        handed_q[sch_gather_user]                         <= 1'b1;
      end
      gather_count_q   <= gather_count_q + 2'(sch_gather_start) - 2'(gather_end);
      gather_started_q <= gather_started_q + 2'(sch_fwd_start && sch_fwd_src) - 2'(gather_end);

      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          decided_q[dec_done_user[lane*3+:3]] <= 1'b1;
        end
      end
    end
  end

  // a job starts without soft symbols, also after a flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_soft_q <= '0;
    end else if (job_begin) begin
      has_soft_q <= '0;
    end else if (sch_gather_start) begin
      has_soft_q[sch_gather_user] <= 1'b1;
    end
  end

  // one Y word and one soft-symbol word of one user, chosen freely and held
  logic [8:0] watch_y_word_q;
  logic [2:0] watch_user_q;
  logic [7:0] watch_soft_word_q;

  always @(posedge clk) begin
    watch_y_word_q    <= watch_y_word;
    watch_user_q      <= watch_user;
    watch_soft_word_q <= watch_soft_word;
  end

  always @* begin
    if (!first_step) begin
      assume (watch_y_word == watch_y_word_q && watch_user == watch_user_q &&
          watch_soft_word == watch_soft_word_q);
    end
  end

  wire y_write = u_ybuf.y_write;
  wire y_read = u_ybuf.read_issue;
  wire y_watch_write = y_write && ic_y_pos[9:1] == watch_y_word;
  wire y_watch_read = y_read && u_ybuf.read_addr_q == watch_y_word;
  wire soft_write = u_soft.gather_write;
  wire soft_read = u_soft.tz_read;
  wire soft_watch_write = soft_write && gather_user == watch_user &&
      ilv_gather_addr[8:1] == watch_soft_word;
  wire soft_watch_read = soft_read && out_user == watch_user && fft_inv_addr[8:1] == watch_soft_word;
  wire gather_watch_beat = gather_valid && ilv_gather_addr[0] && ilv_gather_addr[8:1] == watch_soft_word &&
      gather_count_q != '0 && gather_queue_q[0] == watch_user;

  // the followed words: written in this pass (Y) or by the latest gather of the user (soft symbols),
  // and read by the present reader of Y
  logic y_written_q;
  logic soft_written_q;
  logic gather_watch_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_written_q    <= 1'b0;
      soft_written_q <= 1'b0;
      gather_watch_seen_q <= 1'b0;
    end else begin
      if (proc_clear || gather_end) begin
        gather_watch_seen_q <= 1'b0;
      end else if (gather_watch_beat) begin
        gather_watch_seen_q <= 1'b1;
      end
      if (proc_clear || pass_start) begin
        y_written_q <= 1'b0;
      end else if (y_watch_write) begin
        y_written_q <= 1'b1;
      end
      if (sch_gather_start && sch_gather_user == watch_user) begin
        soft_written_q <= 1'b0;
      end else if (soft_watch_write) begin
        soft_written_q <= 1'b1;
      end
    end
  end

  // what the neighbours guarantee
  logic [116:0] head_desc_q;

  always @(posedge clk) begin
    head_desc_q <= head_desc;
  end

  always @* begin
    if (first_step) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      // a valid job has an active user and an antenna, and every active user a cap of 1 to 8
      if (job_begin && head_code == 4'(PFD_ST_OK)) begin
        assume (head_desc[PFD_D_USERS+:Users] != '0 && head_desc[PFD_D_ANTS+:PFD_NA] != '0);
        for (int user = 0; user < Users; user++) begin
          if (head_desc[PFD_D_USERS+user]) begin
            assume (head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:4] >= 4'd1 &&
                head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:4] <= 4'd8);
          end
        end
      end

      // the head job stays in place from its start until it has finished
      if (u_seq.proc_q != ProcIdle && u_seq.proc_q != ProcDone) begin
        assume (head_desc == head_desc_q);
      end

      // the combiner sends every position of Y once after the pass has started, the last one last
      if (y_valid) begin
        assume (y_open_q);
      end
      if (y_watch_write) begin
        assume (!y_written_q);
      end
      if (y_valid && ic_y_pos == LastPos) begin
        assume (y_written_q || watch_y_word == LastPos[9:1]);
      end

      // the inverse engine returns each transform after its input has ended
      if (inv_valid) begin
        assume (out_count_q != '0);
      end

      // pfd_ilv streams the gathers it was handed in order, each once the forward engine has started
      // it, with every word once and the last beat after the others
      if (gather_valid) begin
        assume (gather_count_q != '0 && gather_started_q != '0);
      end
      if (gather_watch_beat) begin
        assume (!gather_watch_seen_q);
      end
      if (gather_end && gather_queue_q[0] == watch_user) begin
        assume (gather_watch_seen_q || gather_watch_beat);
      end

      // the pass reads behind the last gather, so no gather runs while Y comes out of the combiner
      if (y_valid) begin
        assume (gather_count_q == '0);
      end

      // a user is decided once a pass, after its inverse output has ended
      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          assume (u_seq.proc_q == ProcIter);
          assume (out_done_q[dec_done_user[lane*3+:3]] && !decided_q[dec_done_user[lane*3+:3]]);
        end
      end
      if (done_valid == 2'b11) begin
        assume (dec_done_user[2:0] != dec_done_user[5:3]);
      end
    end
  end

  // strengthening: the sequencer, the feed and the buffers against the reference

  wire [2:0] proc_state = u_seq.proc_q;
  wire [2:0] feed_state = u_seq.u_feed.feed_q;
  wire [Users-1:0] feed_left = u_seq.u_feed.feed_left_q;
  wire [2:0] assign_user = u_seq.u_feed.sch_assign_user;
  wire [2:0] read_user = u_ybuf.read_user_q;
  wire read_on = u_ybuf.read_busy_q || (u_ybuf.read_s1 && u_ybuf.read_last_s1);
  wire [Users-1:0] read_bit = read_on ? Users'(1) << read_user : '0;
  wire [Users-1:0] assign_bit = Users'(1) << assign_user;
  wire [Users-1:0] running = u_seq.u_iter.running_q;
  wire [Users-1:0] up_to_assign = (Users'(2) << assign_user) - 1'b1;
  wire [Users-1:0] up_to_read = (Users'(2) << read_user) - 1'b1;

  logic [Users-1:0] out_pending;
  logic [Users-1:0] gather_pending;
  logic gathers_handed;
  logic unstarted_handed;

  always @* begin
    out_pending = '0;
    gather_pending = '0;
    gathers_handed = 1'b1;
    unstarted_handed = 1'b1;
    for (int k = 0; k < 2; k++) begin
      if (2'(k) < gather_count_q && 2'(k) >= u_seq.u_iter.queue_fwd_q) begin
        unstarted_handed = unstarted_handed && handed_q[gather_queue_q[k]] &&
            !u_seq.u_iter.gathered_q[gather_queue_q[k]];
      end
      if (2'(k) < out_count_q) begin
        out_pending[out_queue_q[k]] = 1'b1;
      end
      if (2'(k) < gather_count_q) begin
        gather_pending[gather_queue_q[k]] = 1'b1;
        gathers_handed = gathers_handed && handed_q[gather_queue_q[k]];
      end
    end
  end

  always @* begin
    if (rst_n && !first_step) begin
      // outside a pass nothing is owned
      if (proc_state != ProcIter) begin
        assert (readers_q == '0 && !y_open_q && !stream_open_q && !read_on && out_count_q == '0);
        assert (feed_state == FeedIdle);
      end
      assert ((readers_q & ~running) == '0);
      assert (!y_open_q || stream_open_q);
      assert (y_open_q || readers_q == '0 || y_written_q);

      // the pass writes Y and streams its first user
      if (stream_open_q) begin
        assert (feed_state == FeedFirst || feed_state == FeedHold);
        assert (readers_q != '0 && u_seq.u_feed.stream_user_q == reader);
        assert (feed_left == (readers_q & ~(Users'(1) << reader)));
        assert (!read_on && out_count_q == '0 && u_ybuf.hold_q == !y_open_q);
        assert (out_done_q == '0 && handed_q == '0);
      end else if (readers_q != '0) begin
        assert (feed_state == FeedNext || feed_state == FeedAssign || feed_state == FeedStart ||
            feed_state == FeedDone);
        assert (!y_open_q);
      end
      if (!stream_open_q && proc_state == ProcIter) begin
        if (feed_state == FeedAssign || feed_state == FeedStart) begin
          assert (readers_q == (feed_left | assign_bit | read_bit));
          assert ((feed_left & up_to_assign) == '0 && (read_bit & assign_bit) == '0);
          assert (!read_on || read_user < assign_user);
        end else if (feed_state == FeedNext || feed_state == FeedDone) begin
          assert (readers_q == (feed_left | read_bit));
          assert (!read_on || (feed_left & up_to_read) == '0);
          assert (feed_state != FeedDone || feed_left == '0);
        end else begin
          assert (feed_state != FeedFirst && feed_state != FeedHold);
          assert (readers_q == '0 && !read_on);
        end
      end
      if (read_on) begin
        assert (readers_q[read_user] && !stream_open_q);
      end
      if (u_ybuf.read_s1 && u_ybuf.read_last_s1) begin
        assert (!u_ybuf.read_busy_q);
      end
      if (sch_inv_valid && !sch_inv_last) begin
        assert (stream_open_q || read_on);
      end

      // the inverse engine
      assert (out_count_q == u_ybuf.out_count_q && out_count_q <= 2'd2);
      assert (out_count_q == '0 || out_queue_q[0] == u_ybuf.out_user_q[0]);
      assert (out_count_q != 2'd2 || (out_queue_q[1] == u_ybuf.out_user_q[1] &&
          out_queue_q[0] != out_queue_q[1]));
      assert ((out_pending & readers_q) == '0 && (out_pending & out_done_q) == '0);
      assert ((out_pending & ~running) == '0 && (readers_q & out_done_q) == '0);
      if (u_ybuf.read_s1 && u_ybuf.read_last_s1) begin
        assert (out_count_q != 2'd2);
      end
      assert (stream_open_q || !u_ybuf.hold_q);

      // decisions and gathers
      assert (proc_state <= ProcFlush);
      assert (!(proc_state == ProcHalt || proc_state == ProcFlush) || proc_clear);
      assert (!proc_clear || (u_seq.fail_q && proc_state != ProcIdle));
      assert (u_seq.u_iter.queue_fwd_q <= u_seq.u_iter.queue_count_q);
      assert (gather_started_q == u_seq.u_iter.queue_fwd_q);
      if (proc_state == ProcIter) begin
        assert ((u_seq.u_iter.continue_q & ~u_seq.next_running) == '0);
        assert ((u_seq.u_iter.continue_q & ~decided_q) == '0);
        assert ((running & ~head_desc[PFD_D_USERS+:Users]) == '0);
        assert ((out_done_q & ~running) == '0);
      end
      assert (decided_q == u_seq.u_iter.decided_q);
      assert ((decided_q & ~out_done_q) == '0);
      assert (handed_q == u_seq.u_iter.issued_q && has_soft_q == fb);
      assert (gather_count_q == u_seq.u_iter.queue_count_q && gather_count_q <= 2'd2);
      assert (gather_count_q == '0 || gather_queue_q[0] == u_seq.u_iter.queue_user_q[0]);
      assert (gather_count_q != 2'd2 || (gather_queue_q[1] == u_seq.u_iter.queue_user_q[1] &&
          gather_queue_q[0] != gather_queue_q[1]));
      assert ((owed_q & out_done_q) == '0);
      if (proc_state == ProcFront) begin
        assert (decided_q == '0 && out_done_q == '0);
        assert (u_seq.u_iter.released_q == '0 && head_desc[PFD_D_USERS+:Users] != '0);
      end
      if (proc_state == ProcDrain || proc_state == ProcDone) begin
        assert ((u_seq.fail_q || u_seq.u_iter.continue_q == '0) && (running & ~decided_q) == '0);
      end
      if (proc_state == ProcIter) begin
        assert ((u_seq.u_iter.gathered_q & ~handed_q) == '0);
        assert (unstarted_handed);
        assert ((handed_q & ~decided_q) == '0);
        if (!y_open_q) begin
          assert (gathers_handed);
        end
      end

      // the followed soft-symbol word
      if (gather_count_q != '0 && gather_queue_q[0] == watch_user) begin
        assert (soft_written_q == gather_watch_seen_q);
      end else begin
        assert (!gather_watch_seen_q);
      end
      if (gather_count_q == 2'd2 && gather_queue_q[1] == watch_user) begin
        assert (!soft_written_q);
      end
      if ((proc_state == ProcFront || proc_state == ProcIter || proc_state == ProcDrain) && !proc_clear &&
          has_soft_q[watch_user] && !gather_pending[watch_user]) begin
        assert (soft_written_q);
      end
    end
  end

`ifdef PROVE_YBUF
  // Y belongs to a pass from its start until every user of the pass has taken its inverse input. It
  // is written by that pass's combiner output only, before any user reads it, and read by the users
  // of that pass in user order, each word once per user and only after the pass wrote it.
  always @* begin
    if (rst_n && !first_step) begin
      y_released_before_pass :
      assert (!pass_start || (readers_q == '0 && !y_open_q && !inv_read_busy));
      y_written_while_owned : assert (!y_write || (stream_open_q && !inv_read_busy));
      y_stream_of_owner : assert (!y_write || inv_stream_user == reader);
      y_read_by_owner :
      assert (!y_read || (!stream_open_q && readers_q != '0 && u_ybuf.read_user_q == reader));
      y_read_after_write : assert (!y_watch_read || y_written_q);
      inverse_input_owned : assert (!(sch_inv_valid && !sch_inv_last) || readers_q != '0);
      inverse_pending_bound : assert (!input_end || out_count_q != 2'd2 || output_end);
      inverse_output_user : assert (!inv_valid || out_user == out_queue_q[0]);
    end
  end
`endif

`ifdef PROVE_SOFT
  // the soft symbols of a user are written by the gather handed out for that user, and read by the
  // time pass of the next pass for that user only, after they were written. A new gather of the
  // user is handed out only after that time pass has read them, and once a pass.
  always @* begin
    if (rst_n && !first_step) begin
      soft_written_by_owner :
      assert (!soft_write || (gather_count_q != '0 && gather_user == gather_queue_q[0]));
      soft_read_by_owner :
      assert (!inv_valid || (out_user == out_queue_q[0] && soft_read == has_soft_q[out_user]));
      soft_read_after_write : assert (!soft_watch_read || soft_written_q);
      soft_released_before_gather :
      assert (!sch_gather_start || (!owed_q[sch_gather_user] && !handed_q[sch_gather_user]));
      gather_room : assert (!sch_gather_start || gather_count_q != 2'd2 || gather_end);
    end
  end
`endif

  // a write of each followed word, also after a flush, and a pass that follows a flush
  logic cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (proc_clear) begin
      cleared_q <= 1'b1;
    end
  end

  always @* begin
    if (rst_n && !first_step) begin
      cover (y_watch_write && watch_y_word == 9'd3);
      cover (y_watch_write && cleared_q);
      cover (pass_start && cleared_q);
    end
  end

endmodule
