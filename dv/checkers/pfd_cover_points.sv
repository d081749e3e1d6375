module pfd_cover_port #(
    parameter int TUSER_W = 25
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tvalid,
    input logic               tready,
    input logic [TUSER_W-1:0] tuser,
    input logic               tlast,
    input logic [       31:0] expected_beats,
    output logic              start_beat,
    output logic [       5:0] events
);

  localparam int CountW = 32;

  function automatic logic [7:0] number_check(input logic [15:0] number);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 15; i >= 0; i--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ number[i]) ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  wire beat = tvalid && tready;
  wire flagged = tuser[0];
  wire check_ok = tuser[24:17] == number_check(tuser[16:1]);
  wire start = beat && flagged && check_ok;
  wire bad_start = beat && flagged && !check_ok;

  assign start_beat = start;

  // block length against the expected one
  logic in_block;
  logic [CountW-1:0] beats;
  logic after_error;
  wire [CountW-1:0] beats_next = start ? 1 : beats + 1;
  wire cut = start && in_block;
  wire ends = beat && tlast && (start || in_block);
  wire ends_short = ends && beats_next < expected_beats;
  wire ends_long = ends && beats_next > expected_beats;
  wire ends_exact = ends && beats_next == expected_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 1'b0;
      beats <= '0;
      after_error <= 1'b0;
    end else begin
      if (start || (beat && in_block)) begin
        beats <= beats_next;
      end
      if (ends) begin
        in_block <= 1'b0;
      end else if (start) begin
        in_block <= 1'b1;
      end
      if (cut || ends_short || ends_long || bad_start) begin
        after_error <= 1'b1;
      end else if (ends_exact) begin
        after_error <= 1'b0;
      end
    end
  end

  // short, cut, long, bad check, resynchronized, backpressure
  assign events = {
    tvalid && !tready, ends_exact && after_error, bad_start, ends_long, cut, ends_short
  };

endmodule

module pfd_cover_points (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic [ 11:0] s_axi_awaddr,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  1:0] s_axi_bresp,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [ 11:0] s_axi_araddr,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,
    input logic [ 31:0] s_axi_rdata,
    input logic         s_axis_ant0_tvalid,
    input logic         s_axis_ant0_tready,
    input logic [ 24:0] s_axis_ant0_tuser,
    input logic         s_axis_ant0_tlast,
    input logic         s_axis_ant1_tvalid,
    input logic         s_axis_ant1_tready,
    input logic [ 24:0] s_axis_ant1_tuser,
    input logic         s_axis_ant1_tlast,
    input logic         s_axis_ant2_tvalid,
    input logic         s_axis_ant2_tready,
    input logic [ 24:0] s_axis_ant2_tuser,
    input logic         s_axis_ant2_tlast,
    input logic         s_axis_ant3_tvalid,
    input logic         s_axis_ant3_tready,
    input logic [ 24:0] s_axis_ant3_tuser,
    input logic         s_axis_ant3_tlast,
    input logic         s_axis_est_tvalid,
    input logic         s_axis_est_tready,
    input logic [ 24:0] s_axis_est_tuser,
    input logic         s_axis_est_tlast,
    input logic         m_axis_bits_tvalid,
    input logic         m_axis_bits_tready,
    input logic         m_axis_bits_tlast,
    input logic         m_axis_status_tvalid,
    input logic         m_axis_status_tready,
    input logic [ 31:0] m_axis_status_tdata,
    input logic         m_axis_status_tlast,
    input logic         ctl_job_valid,
    input logic [116:0] ctl_job_desc,
    input logic         ctl_abort_valid,
    input logic         ctl_abort_all,
    input logic [  7:0] ctl_abort_tag,
    input logic         sch_job_take,
    input logic         sch_retire_valid,
    input logic [  3:0] sch_retire_code,
    input logic [  7:0] sch_retire_crc,
    input logic [ 31:0] sch_retire_iters,
    input logic         sch_busy_rx,
    input logic         sch_busy_proc,
    input logic         sch_bind_valid,
    input logic [  7:0] sch_bind_prefix,
    input logic         fft_rx_done,
    input logic         sch_fwd_start,
    input logic         fft_fwd_valid,
    input logic         fft_fwd_last,
    input logic         sch_pass_valid,
    input logic         sch_pass_first,
    input logic         sch_pass_last,
    input logic         slv_out_valid,
    input logic [  2:0] slv_out_clamps,
    input logic         sch_inv_valid,
    input logic         fft_inv_valid,
    input logic         fft_inv_last,
    input logic         sch_tz_valid,
    input logic         ic_tz_valid,
    input logic         ic_tz_last,
    input logic         map_llr_valid,
    input logic [ 31:0] map_llr_data,
    input logic [  1:0] ilv_dec_valid,
    input logic [  1:0] ilv_dec_first,
    input logic [  1:0] dec_done_valid,
    input logic         sch_gather_start,
    input logic         ilv_gather_valid,
    input logic         ilv_gather_last,
    input logic         ilv_perm_rebuild,
    input logic         fft_perr,
    input logic         ic_perr,
    input logic         ilv_perr,
    input logic         dec_perr,
    input logic         sch_parity_err,
    input logic         sch_dec_drop,
    input logic         sch_flush
);

  localparam int QueueDepth = 16;
  localparam int TakenDepth = 8;
  localparam int DescW = 117;
  localparam int Users = 8;
  localparam int UserField = 44;
  localparam int UserW = 9;
  localparam int EstimateBeats = 32769;
  localparam int SymbolBeats = 1024;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrPush = 12'h038;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeCrc = 4'd1;
  localparam logic [3:0] CodeAborted = 4'd3;
  localparam logic [3:0] CodeWatchdog = 4'd7;
  localparam logic [3:0] CodeParity = 4'd8;
  localparam logic [7:0] LlrTop = 8'sd127;
  localparam logic [7:0] LlrBottom = -8'sd127;

  // status record words
  logic [1:0] status_word;
  wire status_beat = m_axis_status_tvalid && m_axis_status_tready;
  wire status_first = status_beat && status_word == 2'd0;
  wire [3:0] status_code = m_axis_status_tdata[11:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_word <= 2'd0;
    end else if (status_beat) begin
      status_word <= m_axis_status_tlast ? 2'd0 : status_word + 2'd1;
    end
  end

  // each point is written out by hand, because the second simulator counts the cover points of
  // all generate iterations, and of all instances of a module, as one point
  cover_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd0);

  cover_status_crc :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd1);

  cover_status_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd2);

  cover_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd3);

  cover_status_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd4);

  cover_status_missing :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd5);

  cover_status_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd6);

  cover_status_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd7);

  cover_status_parity :
  cover property (@(posedge clk) disable iff (!rst_n) status_first && status_code == 4'd8);

  cover_pivot_field :
  cover property (@(posedge clk) disable iff (!rst_n)
    status_beat && status_word == 2'd1 && m_axis_status_tdata[31:16] != 16'd0);

  cover_pivot_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) slv_out_valid && slv_out_clamps != 3'd0);

  // queue occupancy from pushes answered OKAY and records sent
  logic [11:0] write_address;
  logic [4:0] queue_count;
  wire write_answer = s_axi_bvalid && s_axi_bready;
  wire push_answer = write_answer && write_address == AddrPush;
  wire push_taken = push_answer && s_axi_bresp == RespOkay;
  wire push_refused = push_answer && s_axi_bresp != RespOkay;
  wire record_sent = status_beat && m_axis_status_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address <= '0;
      queue_count <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        write_address <= s_axi_awaddr;
      end
      if (push_taken && !record_sent && queue_count != 5'(QueueDepth)) begin
        queue_count <= queue_count + 5'd1;
      end else if (record_sent && !push_taken && queue_count != 5'd0) begin
        queue_count <= queue_count - 5'd1;
      end
    end
  end

  cover_push_empty :
  cover property (@(posedge clk) disable iff (!rst_n) push_taken && queue_count == 5'd0);

  cover_push_fills :
  cover property (@(posedge clk) disable iff (!rst_n) push_taken && queue_count == 5'(QueueDepth - 1));

  cover_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) push_refused && queue_count == 5'(QueueDepth));

  cover_abort_empty :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_abort_valid && queue_count == 5'd0);

  cover_abort_full :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_abort_valid && queue_count == 5'(QueueDepth));

  cover_retire_full :
  cover property (@(posedge clk) disable iff (!rst_n) record_sent && queue_count == 5'(QueueDepth));

  cover_retire_empties :
  cover property (@(posedge clk) disable iff (!rst_n) record_sent && queue_count == 5'd1);

  // descriptors of the jobs taken and not yet retired, oldest first
  logic [DescW-1:0] taken_desc[TakenDepth];
  logic [2:0] taken_head;
  logic [2:0] taken_tail;
  logic [3:0] taken_count;
  wire [DescW-1:0] oldest = taken_desc[taken_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_head <= '0;
      taken_tail <= '0;
      taken_count <= '0;
    end else begin
      if (sch_job_take) begin
        taken_desc[taken_tail] <= ctl_job_desc;
        taken_tail <= taken_tail + 3'd1;
      end
      if (sch_retire_valid && taken_count != 4'd0) begin
        taken_head <= taken_head + 3'd1;
      end
      taken_count <= taken_count + 4'(sch_job_take) - 4'(sch_retire_valid && taken_count != 4'd0);
    end
  end

  function automatic logic abort_names(input logic [DescW-1:0] desc);
    return ctl_abort_valid && (ctl_abort_all || ctl_abort_tag == desc[7:0]);
  endfunction

  logic abort_taken;

  always_comb begin
    abort_taken = 1'b0;
    for (int i = 0; i < TakenDepth; i++) begin
      if (4'(i) < taken_count && abort_names(taken_desc[3'(taken_head+i)])) begin
        abort_taken = 1'b1;
      end
    end
  end

  // stages of the processed job, each from its first input to its last output
  logic waiting;
  logic forward;
  logic frequency;
  logic inverse;
  logic time_pass;
  logic decoding;
  logic gathering;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      forward <= 1'b0;
      frequency <= 1'b0;
      inverse <= 1'b0;
      time_pass <= 1'b0;
      decoding <= 1'b0;
      gathering <= 1'b0;
    end else begin
      if (sch_retire_valid) begin
        waiting <= 1'b0;
      end else if (fft_rx_done && sch_busy_proc) begin
        waiting <= 1'b1;
      end

      if (fft_fwd_valid && fft_fwd_last) begin
        forward <= 1'b0;
      end else if (sch_fwd_start) begin
        forward <= 1'b1;
      end

      if (sch_pass_valid && sch_pass_last) begin
        frequency <= 1'b0;
      end else if (sch_pass_valid && sch_pass_first) begin
        frequency <= 1'b1;
      end

      if (fft_inv_valid && fft_inv_last) begin
        inverse <= 1'b0;
      end else if (sch_inv_valid) begin
        inverse <= 1'b1;
      end

      if (ic_tz_valid && ic_tz_last) begin
        time_pass <= 1'b0;
      end else if (sch_tz_valid) begin
        time_pass <= 1'b1;
      end

      if (dec_done_valid != 2'b00) begin
        decoding <= 1'b0;
      end else if ((ilv_dec_valid & ilv_dec_first) != 2'b00) begin
        decoding <= 1'b1;
      end

      if (ilv_gather_valid && ilv_gather_last) begin
        gathering <= 1'b0;
      end else if (sch_gather_start) begin
        gathering <= 1'b1;
      end

      if (sch_flush || !sch_busy_proc) begin
        forward <= 1'b0;
        frequency <= 1'b0;
        inverse <= 1'b0;
        time_pass <= 1'b0;
        decoding <= 1'b0;
        gathering <= 1'b0;
      end
    end
  end

  wire abort_processed = sch_busy_proc && abort_names(oldest);

  cover_abort_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
    ctl_job_valid && abort_names(ctl_job_desc));

  cover_abort_receiving :
  cover property (@(posedge clk) disable iff (!rst_n) sch_busy_rx && abort_taken);

  cover_abort_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && abort_taken);

  cover_abort_forward :
  cover property (@(posedge clk) disable iff (!rst_n) forward && abort_processed);

  cover_abort_frequency :
  cover property (@(posedge clk) disable iff (!rst_n) frequency && abort_processed);

  cover_abort_inverse :
  cover property (@(posedge clk) disable iff (!rst_n) inverse && abort_processed);

  cover_abort_time :
  cover property (@(posedge clk) disable iff (!rst_n) time_pass && abort_processed);

  cover_abort_decoder :
  cover property (@(posedge clk) disable iff (!rst_n) decoding && abort_processed);

  cover_abort_gather :
  cover property (@(posedge clk) disable iff (!rst_n) gathering && abort_processed);

  cover_abort_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_bits_tvalid && abort_processed);

  cover_abort_flush :
  cover property (@(posedge clk) disable iff (!rst_n) sch_flush && ctl_abort_valid);

  // completed jobs by mode and cap
  logic [Users-1:0] active;
  logic [Users-1:0] qam;
  logic [Users-1:0] cap_one;
  logic [Users-1:0] cap_eight;

  always_comb begin
    for (int u = 0; u < Users; u++) begin
      active[u] = oldest[24+u];
      qam[u] = oldest[UserField+UserW*u+8];
      cap_one[u] = oldest[UserField+UserW*u+:4] == 4'd1;
      cap_eight[u] = oldest[UserField+UserW*u+:4] == 4'd8;
    end
  end

  wire completed = sch_retire_valid && taken_count != 4'd0 &&
      (sch_retire_code == CodeOk || sch_retire_code == CodeCrc);
  wire all_qpsk = (active & qam) == '0;
  wire all_qam = (active & ~qam) == '0;
  wire all_cap_one = (active & ~cap_one) == '0;
  wire all_cap_eight = (active & ~cap_eight) == '0;

  cover_qpsk_cap1 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && all_qpsk && all_cap_one);

  cover_qpsk_cap8 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && all_qpsk && all_cap_eight);

  cover_qam_cap1 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && all_qam && all_cap_one);

  cover_qam_cap8 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && all_qam && all_cap_eight);

  cover_mixed_cap1 :
  cover property (@(posedge clk) disable iff (!rst_n)
    completed && !all_qpsk && !all_qam && all_cap_one);

  cover_mixed_cap8 :
  cover property (@(posedge clk) disable iff (!rst_n)
    completed && !all_qpsk && !all_qam && all_cap_eight);

  // a user stops on its CRC after k iterations, before its cap (or at the eighth)
  logic [8:1] stops;

  always_comb begin
    stops = '0;
    for (int k = 1; k <= 8; k++) begin
      for (int u = 0; u < Users; u++) begin
        if (active[u] && sch_retire_crc[u] && sch_retire_iters[4*u+:4] == 4'(k) &&
            (k == 8 || oldest[UserField+UserW*u+:4] > 4'(k))) begin
          stops[k] = 1'b1;
        end
      end
    end
  end

  cover_early_termination_1 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[1]);

  cover_early_termination_2 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[2]);

  cover_early_termination_3 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[3]);

  cover_early_termination_4 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[4]);

  cover_early_termination_5 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[5]);

  cover_early_termination_6 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[6]);

  cover_early_termination_7 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[7]);

  cover_early_termination_8 :
  cover property (@(posedge clk) disable iff (!rst_n) completed && stops[8]);

  // metric saturation at both rails
  logic llr_top;
  logic llr_bottom;

  always_comb begin
    llr_top = 1'b0;
    llr_bottom = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (map_llr_data[8*i+:8] == LlrTop) llr_top = 1'b1;
      if (map_llr_data[8*i+:8] == LlrBottom) llr_bottom = 1'b1;
    end
  end

  cover_llr_top :
  cover property (@(posedge clk) disable iff (!rst_n) map_llr_valid && llr_top);

  cover_llr_bottom :
  cover property (@(posedge clk) disable iff (!rst_n) map_llr_valid && llr_bottom);

  // output backpressure
  cover_bits_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_bits_tvalid && !m_axis_bits_tready);

  cover_bits_stalled_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_bits_tvalid && !m_axis_bits_tready && m_axis_bits_tlast);

  cover_status_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid && !m_axis_status_tready);

  cover_status_stalled_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_status_tvalid && !m_axis_status_tready && m_axis_status_tlast);

  // parity errors by the unit that holds the buffer; the scheduler's own buffers raise no unit net
  logic [2:0] unit_perr_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_perr_seen <= '0;
    end else begin
      unit_perr_seen <= {unit_perr_seen[1:0], fft_perr || ic_perr || ilv_perr || dec_perr};
    end
  end

  cover_parity_fft :
  cover property (@(posedge clk) disable iff (!rst_n) fft_perr && sch_busy_proc);

  cover_parity_ic :
  cover property (@(posedge clk) disable iff (!rst_n) ic_perr && sch_busy_proc);

  cover_parity_ilv :
  cover property (@(posedge clk) disable iff (!rst_n) ilv_perr && sch_busy_proc);

  cover_parity_dec :
  cover property (@(posedge clk) disable iff (!rst_n) dec_perr && sch_busy_proc);

  cover_parity_sch :
  cover property (@(posedge clk) disable iff (!rst_n) sch_parity_err && unit_perr_seen == 3'b000);

  cover_retire_parity :
  cover property (@(posedge clk) disable iff (!rst_n) sch_retire_valid && sch_retire_code == CodeParity);

  // a rebuild raises ilv_perm_rebuild and never ilv_perm_busy
  logic rebuild_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_before <= 1'b0;
    end else begin
      rebuild_before <= ilv_perm_rebuild;
    end
  end

  cover_rebuild_idle :
  cover property (@(posedge clk) disable iff (!rst_n) ilv_perm_rebuild && !sch_busy_proc);

  cover_rebuild_processing :
  cover property (@(posedge clk) disable iff (!rst_n) ilv_perm_rebuild && sch_busy_proc);

  cover_rebuild_ends_processing :
  cover property (@(posedge clk) disable iff (!rst_n)
    rebuild_before && !ilv_perm_rebuild && sch_busy_proc);

  logic [11:0] read_address;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_address <= '0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      read_address <= s_axi_araddr;
    end
  end

  cover_commit_pending_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && s_axi_rready && read_address == AddrStatus && s_axi_rdata[16]);

  // flush of a job stopped by the processing watchdog
  logic [4:0] start_beats;
  logic [4:0] flush_cycles;
  logic flushed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_cycles <= '0;
      flushed <= 1'b0;
    end else begin
      if (sch_flush) begin
        flush_cycles <= flush_cycles + 5'd1;
      end else begin
        flush_cycles <= '0;
      end
      if (sch_flush) begin
        flushed <= 1'b1;
      end else if (sch_retire_valid) begin
        flushed <= 1'b0;
      end
    end
  end

  cover_flush_eight :
  cover property (@(posedge clk) disable iff (!rst_n) !sch_flush && flush_cycles == 5'd8);

  cover_flush_retire_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n)
    flushed && !sch_flush && sch_retire_valid && sch_retire_code == CodeWatchdog);

  cover_flush_retire_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
    flushed && !sch_flush && sch_retire_valid && sch_retire_code == CodeAborted);

  cover_flush_push :
  cover property (@(posedge clk) disable iff (!rst_n) sch_flush && push_answer);

  cover_flush_register :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_flush && ((s_axi_arvalid && s_axi_arready) || (s_axi_awvalid && s_axi_awready)));

  cover_flush_receiving :
  cover property (@(posedge clk) disable iff (!rst_n) sch_flush && sch_busy_rx);

  cover_flush_start_beat :
  cover property (@(posedge clk) disable iff (!rst_n) sch_flush && start_beats != 5'd0);

  cover_drop_bits_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_dec_drop && m_axis_bits_tvalid && !m_axis_bits_tready);

  // reset under traffic and the first transfer after it; the flags below are
  // outside the reset on purpose, so they see across it
  logic traffic_before = 1'b0;
  logic aw_seen;
  logic ar_seen;
  logic [4:0] stream_seen;
  wire [4:0] stream_valid = {
    s_axis_est_tvalid, s_axis_ant3_tvalid, s_axis_ant2_tvalid, s_axis_ant1_tvalid, s_axis_ant0_tvalid
  };
  wire [4:0] stream_ready = {
    s_axis_est_tready, s_axis_ant3_tready, s_axis_ant2_tready, s_axis_ant1_tready, s_axis_ant0_tready
  };

  always @(posedge clk) begin
    traffic_before <= rst_n && (stream_valid != 5'd0 || sch_busy_proc || m_axis_bits_tvalid);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_seen <= 1'b0;
      ar_seen <= 1'b0;
      stream_seen <= '0;
    end else begin
      aw_seen <= aw_seen || s_axi_awready;
      ar_seen <= ar_seen || s_axi_arready;
      stream_seen <= stream_seen | stream_ready;
    end
  end

  cover_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && traffic_before);

  cover_first_write :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && s_axi_awready && !aw_seen);

  cover_first_read :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && s_axi_arready && !ar_seen);

  cover_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
    (stream_valid & stream_ready & ~stream_seen) != 5'd0);

  // framing on each input port
  logic [31:0] antenna_beats;
  logic [5:0] ant0_events;
  logic [5:0] ant1_events;
  logic [5:0] ant2_events;
  logic [5:0] ant3_events;
  logic [5:0] est_events;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      antenna_beats <= 32'(SymbolBeats);
    end else if (sch_bind_valid) begin
      antenna_beats <= 32'(SymbolBeats) + 32'(sch_bind_prefix);
    end
  end

  pfd_cover_port u_ant0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .tvalid        (s_axis_ant0_tvalid),
      .tready        (s_axis_ant0_tready),
      .tuser         (s_axis_ant0_tuser),
      .tlast         (s_axis_ant0_tlast),
      .expected_beats(antenna_beats),
      .start_beat    (start_beats[0]),
      .events        (ant0_events)
  );

  pfd_cover_port u_ant1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .tvalid        (s_axis_ant1_tvalid),
      .tready        (s_axis_ant1_tready),
      .tuser         (s_axis_ant1_tuser),
      .tlast         (s_axis_ant1_tlast),
      .expected_beats(antenna_beats),
      .start_beat    (start_beats[1]),
      .events        (ant1_events)
  );

  pfd_cover_port u_ant2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .tvalid        (s_axis_ant2_tvalid),
      .tready        (s_axis_ant2_tready),
      .tuser         (s_axis_ant2_tuser),
      .tlast         (s_axis_ant2_tlast),
      .expected_beats(antenna_beats),
      .start_beat    (start_beats[2]),
      .events        (ant2_events)
  );

  pfd_cover_port u_ant3 (
      .clk           (clk),
      .rst_n         (rst_n),
      .tvalid        (s_axis_ant3_tvalid),
      .tready        (s_axis_ant3_tready),
      .tuser         (s_axis_ant3_tuser),
      .tlast         (s_axis_ant3_tlast),
      .expected_beats(antenna_beats),
      .start_beat    (start_beats[3]),
      .events        (ant3_events)
  );

  pfd_cover_port u_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .tvalid        (s_axis_est_tvalid),
      .tready        (s_axis_est_tready),
      .tuser         (s_axis_est_tuser),
      .tlast         (s_axis_est_tlast),
      .expected_beats(32'(EstimateBeats)),
      .start_beat    (start_beats[4]),
      .events        (est_events)
  );

  cover_ant0_short_by_last :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_events[0]);

  cover_ant0_cut_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_events[1]);

  cover_ant0_long_block :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_events[2]);

  cover_ant0_bad_check :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_events[3]);

  cover_ant0_resynchronized :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_events[4]);

  cover_ant0_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_events[5]);

  cover_ant1_short_by_last :
  cover property (@(posedge clk) disable iff (!rst_n) ant1_events[0]);

  cover_ant1_cut_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) ant1_events[1]);

  cover_ant1_long_block :
  cover property (@(posedge clk) disable iff (!rst_n) ant1_events[2]);

  cover_ant1_bad_check :
  cover property (@(posedge clk) disable iff (!rst_n) ant1_events[3]);

  cover_ant1_resynchronized :
  cover property (@(posedge clk) disable iff (!rst_n) ant1_events[4]);

  cover_ant1_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ant1_events[5]);

  cover_ant2_short_by_last :
  cover property (@(posedge clk) disable iff (!rst_n) ant2_events[0]);

  cover_ant2_cut_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) ant2_events[1]);

  cover_ant2_long_block :
  cover property (@(posedge clk) disable iff (!rst_n) ant2_events[2]);

  cover_ant2_bad_check :
  cover property (@(posedge clk) disable iff (!rst_n) ant2_events[3]);

  cover_ant2_resynchronized :
  cover property (@(posedge clk) disable iff (!rst_n) ant2_events[4]);

  cover_ant2_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ant2_events[5]);

  cover_ant3_short_by_last :
  cover property (@(posedge clk) disable iff (!rst_n) ant3_events[0]);

  cover_ant3_cut_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) ant3_events[1]);

  cover_ant3_long_block :
  cover property (@(posedge clk) disable iff (!rst_n) ant3_events[2]);

  cover_ant3_bad_check :
  cover property (@(posedge clk) disable iff (!rst_n) ant3_events[3]);

  cover_ant3_resynchronized :
  cover property (@(posedge clk) disable iff (!rst_n) ant3_events[4]);

  cover_ant3_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ant3_events[5]);

  cover_est_short_by_last :
  cover property (@(posedge clk) disable iff (!rst_n) est_events[0]);

  cover_est_cut_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) est_events[1]);

  cover_est_long_block :
  cover property (@(posedge clk) disable iff (!rst_n) est_events[2]);

  cover_est_bad_check :
  cover property (@(posedge clk) disable iff (!rst_n) est_events[3]);

  cover_est_resynchronized :
  cover property (@(posedge clk) disable iff (!rst_n) est_events[4]);

  cover_est_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) est_events[5]);


endmodule

bind pfd_top pfd_cover_points u_cover_points (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axi_awvalid       (s_axi_awvalid),
    .s_axi_awready       (s_axi_awready),
    .s_axi_awaddr        (s_axi_awaddr),
    .s_axi_bvalid        (s_axi_bvalid),
    .s_axi_bready        (s_axi_bready),
    .s_axi_bresp         (s_axi_bresp),
    .s_axi_arvalid       (s_axi_arvalid),
    .s_axi_arready       (s_axi_arready),
    .s_axi_araddr        (s_axi_araddr),
    .s_axi_rvalid        (s_axi_rvalid),
    .s_axi_rready        (s_axi_rready),
    .s_axi_rdata         (s_axi_rdata),
    .s_axis_ant0_tvalid  (s_axis_ant0_tvalid),
    .s_axis_ant0_tready  (s_axis_ant0_tready),
    .s_axis_ant0_tuser   (s_axis_ant0_tuser),
    .s_axis_ant0_tlast   (s_axis_ant0_tlast),
    .s_axis_ant1_tvalid  (s_axis_ant1_tvalid),
    .s_axis_ant1_tready  (s_axis_ant1_tready),
    .s_axis_ant1_tuser   (s_axis_ant1_tuser),
    .s_axis_ant1_tlast   (s_axis_ant1_tlast),
    .s_axis_ant2_tvalid  (s_axis_ant2_tvalid),
    .s_axis_ant2_tready  (s_axis_ant2_tready),
    .s_axis_ant2_tuser   (s_axis_ant2_tuser),
    .s_axis_ant2_tlast   (s_axis_ant2_tlast),
    .s_axis_ant3_tvalid  (s_axis_ant3_tvalid),
    .s_axis_ant3_tready  (s_axis_ant3_tready),
    .s_axis_ant3_tuser   (s_axis_ant3_tuser),
    .s_axis_ant3_tlast   (s_axis_ant3_tlast),
    .s_axis_est_tvalid   (s_axis_est_tvalid),
    .s_axis_est_tready   (s_axis_est_tready),
    .s_axis_est_tuser    (s_axis_est_tuser),
    .s_axis_est_tlast    (s_axis_est_tlast),
    .m_axis_bits_tvalid  (m_axis_bits_tvalid),
    .m_axis_bits_tready  (m_axis_bits_tready),
    .m_axis_bits_tlast   (m_axis_bits_tlast),
    .m_axis_status_tvalid(m_axis_status_tvalid),
    .m_axis_status_tready(m_axis_status_tready),
    .m_axis_status_tdata (m_axis_status_tdata),
    .m_axis_status_tlast (m_axis_status_tlast),
    .ctl_job_valid       (ctl_job_valid),
    .ctl_job_desc        (ctl_job_desc),
    .ctl_abort_valid     (ctl_abort_valid),
    .ctl_abort_all       (ctl_abort_all),
    .ctl_abort_tag       (ctl_abort_tag),
    .sch_job_take        (sch_job_take),
    .sch_retire_valid    (sch_retire_valid),
    .sch_retire_code     (sch_retire_code),
    .sch_retire_crc      (sch_retire_crc),
    .sch_retire_iters    (sch_retire_iters),
    .sch_busy_rx         (sch_busy_rx),
    .sch_busy_proc       (sch_busy_proc),
    .sch_bind_valid      (sch_bind_valid),
    .sch_bind_prefix     (sch_bind_prefix),
    .fft_rx_done         (fft_rx_done),
    .sch_fwd_start       (sch_fwd_start),
    .fft_fwd_valid       (fft_fwd_valid),
    .fft_fwd_last        (fft_fwd_last),
    .sch_pass_valid      (sch_pass_valid),
    .sch_pass_first      (sch_pass_first),
    .sch_pass_last       (sch_pass_last),
    .slv_out_valid       (slv_out_valid),
    .slv_out_clamps      (slv_out_clamps),
    .sch_inv_valid       (sch_inv_valid),
    .fft_inv_valid       (fft_inv_valid),
    .fft_inv_last        (fft_inv_last),
    .sch_tz_valid        (sch_tz_valid),
    .ic_tz_valid         (ic_tz_valid),
    .ic_tz_last          (ic_tz_last),
    .map_llr_valid       (map_llr_valid),
    .map_llr_data        (map_llr_data),
    .ilv_dec_valid       (ilv_dec_valid),
    .ilv_dec_first       (ilv_dec_first),
    .dec_done_valid      (dec_done_valid),
    .sch_gather_start    (sch_gather_start),
    .ilv_gather_valid    (ilv_gather_valid),
    .ilv_gather_last     (ilv_gather_last),
    .ilv_perm_rebuild    (ilv_perm_rebuild),
    .fft_perr            (fft_perr),
    .ic_perr             (ic_perr),
    .ilv_perr            (ilv_perr),
    .dec_perr            (dec_perr),
    .sch_parity_err      (sch_parity_err),
    .sch_dec_drop        (sch_dec_drop),
    .sch_flush           (sch_flush)
);
