module pfd_fft_framer_fv (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic s_tvalid,
    input logic [31:0] s_tdata,
    input logic [24:0] s_tuser,
    input logic s_tlast,
    input logic job_valid,
    input logic [15:0] job_block,
    input logic [7:0] job_prefix,
    input logic job_slot,
    input logic job_slot_free,
    input logic job_stop,
    input logic job_waiting
);

  `include "pfd_defs.vh"

  localparam int SampleWidth = 2 * PFD_SAMPLE_W;
  localparam int CountWidth = 11;
  localparam int WordWidth = PFD_LOG2N - 2;
  localparam logic [1:0] CodeOk = 2'd0;
  localparam logic [1:0] CodeMalformed = 2'd1;
  localparam logic [1:0] CodeMissing = 2'd2;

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

  // descriptors that reach a framer have passed validation, and a stop names the job it serves
  always @* begin
    if (job_valid) begin
      assume (job_prefix >= PFD_PREFIX_MIN && job_prefix <= PFD_PREFIX_MAX);
    end
    if (job_stop) begin
      assume (job_valid);
    end
  end

  // unit under proof
  logic                     s_tready;
  logic                     done;
  logic [              1:0] done_code;
  logic                     capture_beat;
  logic                     start_wait;
  logic [ PFD_SAMPLE_W-1:0] done_peak;
  logic                     write_valid;
  logic                     write_slot;
  logic                     write_half;
  logic [    WordWidth-1:0] write_addr;
  logic [2*SampleWidth-1:0] write_data;

  pfd_fft_framer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .s_tvalid     (s_tvalid),
      .s_tready     (s_tready),
      .s_tdata      (s_tdata),
      .s_tuser      (s_tuser),
      .s_tlast      (s_tlast),
      .job_valid    (job_valid),
      .job_block    (job_block),
      .job_prefix   (job_prefix),
      .job_slot     (job_slot),
      .job_slot_free(job_slot_free),
      .job_stop     (job_stop),
      .job_waiting  (job_waiting),
      .done         (done),
      .done_code    (done_code),
      .done_peak    (done_peak),
      .capture_beat (capture_beat),
      .start_wait   (start_wait),
      .write_valid  (write_valid),
      .write_slot   (write_slot),
      .write_half   (write_half),
      .write_addr   (write_addr),
      .write_data   (write_data)
  );

  // check bits as the remainder of number * x^8 by x^8 + x^2 + x + 1
  function automatic logic [7:0] check_of(input logic [15:0] number);
    logic [23:0] remainder;
    remainder = {number, 8'h00};
    for (int position = 23; position >= 8; position--) begin
      if (remainder[position]) begin
        remainder = remainder ^ (24'h107 << (position - 8));
      end
    end
    return remainder[7:0];
  endfunction

  // beat decode
  logic [15:0] beat_number;
  logic [15:0] number_ahead;
  logic        start_ok;
  logic        number_match;
  logic        number_newer;
  logic        take;

  assign beat_number  = s_tuser[16:1];
  assign start_ok     = s_tuser[0] && s_tuser[24:17] == check_of(beat_number);
  assign number_ahead = beat_number - job_block;
  assign number_match = number_ahead == 16'd0;
  assign number_newer = number_ahead != 16'd0 && number_ahead < 16'h8000;
  assign take         = s_tvalid && s_tready;

  // reference framer
  logic                   in_block;
  logic [ CountWidth-1:0] count;
  logic [            7:0] prefix;
  logic                   slot;
  logic [            9:0] words;
  logic [SampleWidth-1:0] even;

  logic                   bind_expected;
  logic                   capture_expected;
  logic                   wait_expected;
  logic [ CountWidth-1:0] block_last;
  logic [ CountWidth-1:0] index;
  logic                   sample_expected;
  logic                   ends_here;
  logic                   ends_ok;
  logic                   ready_expected;
  logic                   done_expected;
  logic [            1:0] code_expected;

  assign bind_expected = take && start_ok && !in_block && enable && job_valid && number_match &&
      !job_stop;
  assign capture_expected = bind_expected || (take && in_block);
  assign wait_expected = s_tvalid && start_ok && !in_block && enable && job_valid &&
      number_match && !job_slot_free;
  assign block_last = CountWidth'(prefix) + CountWidth'(PFD_N - 1);
  assign index = count - CountWidth'(prefix);
  assign sample_expected = take && in_block && count >= CountWidth'(prefix);
  assign ends_here = s_tvalid && in_block && (start_ok || s_tlast || count == block_last);
  assign ends_ok = ends_here && !start_ok && s_tlast && count == block_last;

  always @* begin
    ready_expected = 1'b1;
    if (start_ok) begin
      ready_expected = !(in_block || (enable && job_valid &&
          (number_newer || (number_match && !job_slot_free))) ||
          (enable && !job_valid && job_waiting));
    end
    done_expected = ends_here;
    code_expected = ends_ok ? CodeOk : CodeMalformed;
    if (!in_block && s_tvalid && start_ok && enable && job_valid && number_newer) begin
      done_expected = 1'b1;
      code_expected = CodeMissing;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 1'b0;
      count    <= '0;
      prefix   <= '0;
      slot     <= 1'b0;
      words    <= '0;
    end else if (job_stop) begin
      in_block <= 1'b0;
    end else if (bind_expected) begin
      in_block <= 1'b1;
      count    <= CountWidth'(1);
      prefix   <= job_prefix;
      slot     <= job_slot;
      words    <= '0;
    end else if (ends_here) begin
      in_block <= 1'b0;
    end else if (take && in_block) begin
      count <= count + 1'b1;
      if (sample_expected && index[0]) begin
        words <= words + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sample_expected && !index[0]) begin
      even <= s_tdata;
    end
  end

  // the framer captures exactly inside blocks that began with a valid start beat
  always @* begin
    if (rst_n) begin
      framer_in_step : assert (u_dut.capturing == in_block);
      no_capture_outside_block : assert (!write_valid || in_block);
      discard_without_stall : assert (!s_tvalid || start_ok || s_tready);
      ready_as_specified : assert (!s_tvalid || s_tready == ready_expected);
    end
  end

  // a captured block is exactly prefix + 1024 beats, or it is reported MALFORMED
  always @* begin
    if (rst_n) begin
      done_as_specified : assert (done == done_expected);
      code_as_specified : assert (!done || done_code == code_expected);
      ok_block_length :
      assert (!(done && done_code == CodeOk) ||
          (take && s_tlast && count == block_last && words == 10'd511 && write_valid));
      wrong_length_malformed :
      assert (!(ends_here && !ends_ok) || (done && done_code == CodeMalformed));
    end
  end

  // the samples after the prefix go in order to the bound slot
  always @* begin
    if (rst_n) begin
      write_as_specified : assert (write_valid == (sample_expected && index[0]));
      write_place :
      assert (!write_valid || (!index[PFD_LOG2N] && write_slot == slot &&
          write_half == index[PFD_LOG2N-1] && write_addr == index[PFD_LOG2N-2:1]));
      write_content : assert (!write_valid || write_data == {s_tdata, even});
      word_count :
      assert (!in_block || words == (count < CountWidth'(prefix) ? 10'd0 : 10'(index >> 1)));
    end
  end

  // beats of the captured block and start beats waiting for the slot, counted by the input watchdog
  always @* begin
    if (rst_n) begin
      capture_as_specified : assert (capture_beat == capture_expected);
      wait_as_specified : assert (start_wait == wait_expected);
      wait_holds_beat : assert (!start_wait || !s_tready);
    end
  end

  // after a stop nothing is written until a valid start beat binds the next block
  logic stop_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_quiet <= 1'b0;
    end else if (job_stop) begin
      stop_quiet <= 1'b1;
    end else if (bind_expected) begin
      stop_quiet <= 1'b0;
    end
  end

  always @* begin
    if (rst_n) begin
      nothing_after_stop : assert (!(stop_quiet && (write_valid || u_dut.capturing)));
    end
  end

  // induction strengthening, the framer registers follow the reference
  always @* begin
    if (rst_n && in_block) begin
      count_in_step :
      assert (u_dut.beat_count == count && u_dut.prefix == prefix && u_dut.slot == slot);
      count_in_range : assert (count >= CountWidth'(1) && count <= block_last);
      prefix_in_range : assert (prefix >= PFD_PREFIX_MIN && prefix <= PFD_PREFIX_MAX);
      even_in_step :
      assert (count <= CountWidth'(prefix) || !index[0] || u_dut.even_sample == even);
    end
  end

  // reachability
  logic resynced;
  logic stop_resynced;
  logic held_for_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resynced      <= 1'b0;
      stop_resynced <= 1'b0;
      held_for_job  <= 1'b0;
    end else begin
      held_for_job <= s_tvalid && start_ok && !in_block && enable && !job_valid && job_waiting;
      if (done && done_code == CodeMalformed) begin
        resynced <= 1'b1;
      end
      if (job_stop && in_block) begin
        stop_resynced <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (resynced && write_valid);
      cover (done && done_code == CodeMalformed && s_tlast);
      cover (done && done_code == CodeMalformed && start_ok);
      cover (done && done_code == CodeMissing);
      cover (stop_resynced && write_valid);
      cover (job_stop && in_block && write_valid);
      cover (start_wait && job_stop);
      cover (held_for_job && bind_expected);
    end
  end

endmodule
