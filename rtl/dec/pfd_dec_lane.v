module pfd_dec_lane (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_llr,
    in_first,
    in_last,
    in_mode,
    in_tag,
    block_allowed,
    block_start,
    lane_mode,
    lane_idle,
    table_ready,
    branch_valid,
    branch_next,
    branch_code,
    branch_message,
    pred_valid,
    pred_source,
    pred_codes,
    ext_valid,
    ext_step,
    ext_data,
    ext_tag,
    ext_last,
    ext_app,
    word_valid,
    word_index,
    word_data,
    word_tag,
    word_last,
    word_mode,
    perr
);

  `include "pfd_defs.vh"

  parameter integer TAG_W = 4;

  localparam integer STATES = PFD_STATES_MAX;
  localparam integer CANDIDATES = PFD_STATES_MAX * PFD_BRANCHES_MAX;
  localparam integer STATE_W = 4;
  localparam integer CODE_W = 4;
  localparam integer SYMBOLS = 1 << CODE_W;
  localparam integer MESSAGE_W = 3;
  localparam integer APP_W = PFD_APP_W;
  localparam integer WORD_W = PFD_WIN * MESSAGE_W;
  localparam integer PM_W = PFD_PM_W;
  localparam integer PM_BUS_W = STATES * PM_W;
  localparam integer LLR_PAIR_W = 2 * PFD_LLR_W;
  localparam integer METRIC_W = PFD_LLR_W + 3;
  localparam integer STEP_W = PFD_LOG2N;
  localparam integer PHASE_W = $clog2(PFD_WIN);
  localparam integer WINDOW_W = STEP_W - PHASE_W;
  localparam integer BANKS = 4;
  localparam integer BANK_W = 2;
  localparam integer ALPHA_DEPTH = 2 * PFD_WIN;
  localparam [PHASE_W-1:0] PHASE_LAST = {PHASE_W{1'b1}};
  localparam [WINDOW_W-1:0] WINDOW_LAST = {WINDOW_W{1'b1}};
  localparam integer PM_LOW_VALUE = -PFD_PM_INIT;
  localparam [PM_W-1:0] PM_LOW = PM_LOW_VALUE[PM_W-1:0];
  // bank ages: the window received this period, one period ago (training), two (forward), three
  localparam [BANK_W-1:0] AGE_INPUT = 2'd0;
  localparam [BANK_W-1:0] AGE_TRAIN = 2'd1;
  localparam [BANK_W-1:0] AGE_FORWARD = 2'd2;
  localparam [BANK_W-1:0] AGE_OUTPUT = 2'd3;
  localparam integer INFO_W = STEP_W + TAG_W + 2;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  output wire in_ready;
  input wire [LLR_PAIR_W-1:0] in_llr;
  input wire in_first;
  input wire in_last;
  input wire in_mode;
  input wire [TAG_W-1:0] in_tag;
  input wire block_allowed;
  output wire block_start;
  output wire lane_mode;
  output wire lane_idle;
  input wire [1:0] table_ready;
  input wire [CANDIDATES-1:0] branch_valid;
  input wire [CANDIDATES*STATE_W-1:0] branch_next;
  input wire [CANDIDATES*CODE_W-1:0] branch_code;
  input wire [CANDIDATES*MESSAGE_W-1:0] branch_message;
  input wire [CANDIDATES-1:0] pred_valid;
  input wire [CANDIDATES*STATE_W-1:0] pred_source;
  input wire [CANDIDATES*SYMBOLS-1:0] pred_codes;
  output wire ext_valid;
  output wire [STEP_W-1:0] ext_step;
  output wire [LLR_PAIR_W-1:0] ext_data;
  output wire [TAG_W-1:0] ext_tag;
  output wire ext_last;
  output wire [SYMBOLS*APP_W-1:0] ext_app;
  output wire word_valid;
  output wire [WINDOW_W-1:0] word_index;
  output wire [WORD_W-1:0] word_data;
  output wire [TAG_W-1:0] word_tag;
  output wire word_last;
  output wire word_mode;
  output wire perr;

  // initial path metrics: state 0 at 0, the others at -PFD_PM_INIT
  wire [PM_BUS_W-1:0] pm_terminated = {{(STATES - 1) {PM_LOW}}, {PM_W{1'b0}}};

  // window schedule
  reg lane_mode_q;
  reg [PHASE_W-1:0] phase_q;
  reg [BANK_W-1:0] period_q;
  reg in_busy_q;
  reg in_period_q;
  reg [WINDOW_W-1:0] in_window_q;
  reg [TAG_W-1:0] in_tag_q;
  reg train_valid_q;
  reg [WINDOW_W-1:0] train_window_q;
  reg [TAG_W-1:0] train_tag_q;
  reg forward_valid_q;
  reg [WINDOW_W-1:0] forward_window_q;
  reg [TAG_W-1:0] forward_tag_q;
  reg output_valid_q;
  reg [WINDOW_W-1:0] output_window_q;
  reg [TAG_W-1:0] output_tag_q;

  // stage 1 (bank data) and stage 2 (add-compare-select) copies of the schedule
  reg [PHASE_W-1:0] phase_s1;
  reg [BANK_W-1:0] period_s1;
  reg train_valid_s1;
  reg [WINDOW_W-1:0] train_window_s1;
  reg forward_valid_s1;
  reg [WINDOW_W-1:0] forward_window_s1;
  reg output_valid_s1;
  reg [WINDOW_W-1:0] output_window_s1;
  reg [TAG_W-1:0] output_tag_s1;
  reg [PHASE_W-1:0] phase_s2;
  reg alpha_bank_s2;
  reg forward_valid_s2;
  reg output_valid_s2;
  reg [WINDOW_W-1:0] output_window_s2;
  reg [TAG_W-1:0] output_tag_s2;
  reg fire_q;
  wire output_busy;

  // flush copy of this lane
  reg flush_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  wire step_offered = in_valid && !flush_q;

  // a period with no window in flight has no phase, so a block may start at once
  wire windows_empty = !in_period_q && !train_valid_q && !forward_valid_q && !output_valid_q;
  wire [PHASE_W-1:0] phase = windows_empty ? {PHASE_W{1'b0}} : phase_q;
  wire at_boundary = phase == {PHASE_W{1'b0}};
  wire period_end = phase == PHASE_LAST;
  wire                stages_busy = train_valid_s1 || forward_valid_s1 || output_valid_s1 ||
      forward_valid_s2 || output_valid_s2;
  wire windows_busy = train_valid_q || forward_valid_q || output_valid_q || stages_busy;
  wire mode_match = in_mode == lane_mode_q;
  wire                start = at_boundary && !in_busy_q && step_offered && mode_match &&
      table_ready[lane_mode_q] && block_allowed;
  wire period_input = at_boundary ? (in_busy_q || start) : in_period_q;
  wire tick = period_input ? step_offered : windows_busy && !flush_q;
  wire accept = step_offered && period_input;
  wire idle = windows_empty && !stages_busy && !fire_q && !output_busy && !in_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mode_q      <= 1'b0;
      phase_q          <= {PHASE_W{1'b0}};
      period_q         <= {BANK_W{1'b0}};
      in_busy_q        <= 1'b0;
      in_period_q      <= 1'b0;
      in_window_q      <= {WINDOW_W{1'b0}};
      in_tag_q         <= {TAG_W{1'b0}};
      train_valid_q    <= 1'b0;
      train_window_q   <= {WINDOW_W{1'b0}};
      train_tag_q      <= {TAG_W{1'b0}};
      forward_valid_q  <= 1'b0;
      forward_window_q <= {WINDOW_W{1'b0}};
      forward_tag_q    <= {TAG_W{1'b0}};
      output_valid_q   <= 1'b0;
      output_window_q  <= {WINDOW_W{1'b0}};
      output_tag_q     <= {TAG_W{1'b0}};
    end else if (flush_q) begin
      lane_mode_q      <= 1'b0;
      phase_q          <= {PHASE_W{1'b0}};
      period_q         <= {BANK_W{1'b0}};
      in_busy_q        <= 1'b0;
      in_period_q      <= 1'b0;
      in_window_q      <= {WINDOW_W{1'b0}};
      in_tag_q         <= {TAG_W{1'b0}};
      train_valid_q    <= 1'b0;
      train_window_q   <= {WINDOW_W{1'b0}};
      train_tag_q      <= {TAG_W{1'b0}};
      forward_valid_q  <= 1'b0;
      forward_window_q <= {WINDOW_W{1'b0}};
      forward_tag_q    <= {TAG_W{1'b0}};
      output_valid_q   <= 1'b0;
      output_window_q  <= {WINDOW_W{1'b0}};
      output_tag_q     <= {TAG_W{1'b0}};
    end else begin
      // the tables follow the mode of the next block once the lane has drained
      if (idle && step_offered && !mode_match) begin
        lane_mode_q <= in_mode;
      end

      if (windows_empty && !start) begin
        phase_q <= {PHASE_W{1'b0}};
      end else if (tick) begin
        phase_q <= phase + 1'b1;
      end

      if (tick && at_boundary) begin
        in_period_q <= period_input;
        if (start) begin
          in_busy_q   <= 1'b1;
          in_window_q <= {WINDOW_W{1'b0}};
          in_tag_q    <= in_tag;
        end
      end

      if (tick && period_end) begin
        period_q         <= period_q + 1'b1;
        in_period_q      <= 1'b0;
        train_valid_q    <= in_period_q;
        train_window_q   <= in_window_q;
        train_tag_q      <= in_tag_q;
        forward_valid_q  <= train_valid_q;
        forward_window_q <= train_window_q;
        forward_tag_q    <= train_tag_q;
        output_valid_q   <= forward_valid_q;
        output_window_q  <= forward_window_q;
        output_tag_q     <= forward_tag_q;
        if (in_period_q) begin
          in_window_q <= in_window_q + 1'b1;
          if (in_window_q == WINDOW_LAST) begin
            in_busy_q <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_s1          <= {PHASE_W{1'b0}};
      period_s1         <= {BANK_W{1'b0}};
      train_valid_s1    <= 1'b0;
      train_window_s1   <= {WINDOW_W{1'b0}};
      forward_valid_s1  <= 1'b0;
      forward_window_s1 <= {WINDOW_W{1'b0}};
      output_valid_s1   <= 1'b0;
      output_window_s1  <= {WINDOW_W{1'b0}};
      output_tag_s1     <= {TAG_W{1'b0}};
      phase_s2          <= {PHASE_W{1'b0}};
      alpha_bank_s2     <= 1'b0;
      forward_valid_s2  <= 1'b0;
      output_valid_s2   <= 1'b0;
      output_window_s2  <= {WINDOW_W{1'b0}};
      output_tag_s2     <= {TAG_W{1'b0}};
    end else if (flush_q) begin
      phase_s1          <= {PHASE_W{1'b0}};
      period_s1         <= {BANK_W{1'b0}};
      train_valid_s1    <= 1'b0;
      train_window_s1   <= {WINDOW_W{1'b0}};
      forward_valid_s1  <= 1'b0;
      forward_window_s1 <= {WINDOW_W{1'b0}};
      output_valid_s1   <= 1'b0;
      output_window_s1  <= {WINDOW_W{1'b0}};
      output_tag_s1     <= {TAG_W{1'b0}};
      phase_s2          <= {PHASE_W{1'b0}};
      alpha_bank_s2     <= 1'b0;
      forward_valid_s2  <= 1'b0;
      output_valid_s2   <= 1'b0;
      output_window_s2  <= {WINDOW_W{1'b0}};
      output_tag_s2     <= {TAG_W{1'b0}};
    end else if (tick) begin
      phase_s1          <= phase;
      period_s1         <= period_q;
      train_valid_s1    <= train_valid_q;
      train_window_s1   <= train_window_q;
      forward_valid_s1  <= forward_valid_q;
      forward_window_s1 <= forward_window_q;
      output_valid_s1   <= output_valid_q;
      output_window_s1  <= output_window_q;
      output_tag_s1     <= output_tag_q;
      phase_s2          <= phase_s1;
      alpha_bank_s2     <= period_s1[0];
      forward_valid_s2  <= forward_valid_s1;
      output_valid_s2   <= output_valid_s1;
      output_window_s2  <= output_window_s1;
      output_tag_s2     <= output_tag_s1;
    end
  end

  // window banks, rotating through the four ages
  wire [BANKS*LLR_PAIR_W-1:0] bank_rdata;
  wire [           BANKS-1:0] bank_perr;
  wire [         PHASE_W-1:0] phase_reversed = PHASE_LAST - phase;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_INDEX = bank;
      wire [ BANK_W-1:0] age = period_q - BANK_INDEX;
      reg                enable;
      reg  [PHASE_W-1:0] address;

      always @* begin
        case (age)
          AGE_INPUT: begin
            enable  = accept;
            address = phase;
          end
          AGE_TRAIN: begin
            enable  = tick && train_valid_q;
            address = phase_reversed;
          end
          AGE_FORWARD: begin
            enable  = tick && forward_valid_q;
            address = phase + 1'b1;
          end
          default: begin
            enable  = tick && output_valid_q;
            address = phase_reversed;
          end
        endcase
      end

      pfd_ram_sp #(
          .DEPTH(PFD_WIN),
          .WIDTH(LLR_PAIR_W)
      ) u_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (enable),
          .we   (age == AGE_INPUT),
          .addr (address),
          .wdata(in_llr),
          .rdata(bank_rdata[bank*LLR_PAIR_W+:LLR_PAIR_W]),
          .perr (bank_perr[bank])
      );
    end
  endgenerate

  wire [BANK_W-1:0] train_bank = period_s1 - AGE_TRAIN;
  wire [BANK_W-1:0] forward_bank = period_s1 - AGE_FORWARD;
  wire [BANK_W-1:0] output_bank = period_s1 - AGE_OUTPUT;
  wire [LLR_PAIR_W-1:0] train_llr = bank_rdata[train_bank*LLR_PAIR_W+:LLR_PAIR_W];
  // the forward recursion reads one step ahead for its two-stage metrics, and the first step of
  // its next window is the last read of the training recursion in this period
  wire [LLR_PAIR_W-1:0] forward_llr = (phase_s1 == PHASE_LAST) ? train_llr :
      bank_rdata[forward_bank*LLR_PAIR_W+:LLR_PAIR_W];
  wire [LLR_PAIR_W-1:0] output_llr = bank_rdata[output_bank*LLR_PAIR_W+:LLR_PAIR_W];

  // branch metrics
  wire [CANDIDATES*METRIC_W-1:0] forward_metric;
  wire [CANDIDATES*METRIC_W-1:0] train_metric;
  wire [CANDIDATES*METRIC_W-1:0] output_metric;

  pfd_dec_bm #(
      .MERGED(1)
  ) u_forward_bm (
      .clk             (clk),
      .enable          (tick),
      .mode            (lane_mode_q),
      .llr             (forward_llr),
      .candidate_codes (pred_codes),
      .candidate_metric(forward_metric)
  );

  pfd_dec_bm #(
      .MERGED(0)
  ) u_train_bm (
      .clk             (clk),
      .enable          (tick),
      .mode            (lane_mode_q),
      .llr             (train_llr),
      .candidate_codes (branch_code),
      .candidate_metric(train_metric)
  );

  pfd_dec_bm #(
      .MERGED(0)
  ) u_output_bm (
      .clk             (clk),
      .enable          (tick),
      .mode            (lane_mode_q),
      .llr             (output_llr),
      .candidate_codes (branch_code),
      .candidate_metric(output_metric)
  );

  // recursions: forward over destination states, backward over source states
  reg  [       PM_BUS_W-1:0] alpha_q;
  reg  [       PM_BUS_W-1:0] train_q;
  reg  [       PM_BUS_W-1:0] beta_q;
  wire [       PM_BUS_W-1:0] alpha_next;
  wire [       PM_BUS_W-1:0] train_next;
  wire [       PM_BUS_W-1:0] beta_next;
  wire [CANDIDATES*PM_W-1:0] beta_sums;
  wire [CANDIDATES*PM_W-1:0] unused_forward_sums;
  wire [CANDIDATES*PM_W-1:0] unused_train_sums;

  pfd_dec_acs #(
      .METRIC_W(METRIC_W)
  ) u_forward_acs (
      .pm              (alpha_q),
      .candidate_valid (pred_valid),
      .candidate_source(pred_source),
      .candidate_metric(forward_metric),
      .candidate_sum   (unused_forward_sums),
      .pm_next         (alpha_next)
  );

  pfd_dec_acs #(
      .METRIC_W(METRIC_W)
  ) u_train_acs (
      .pm              (train_q),
      .candidate_valid (branch_valid),
      .candidate_source(branch_next),
      .candidate_metric(train_metric),
      .candidate_sum   (unused_train_sums),
      .pm_next         (train_next)
  );

  pfd_dec_acs #(
      .METRIC_W(METRIC_W)
  ) u_output_acs (
      .pm              (beta_q),
      .candidate_valid (branch_valid),
      .candidate_source(branch_next),
      .candidate_metric(output_metric),
      .candidate_sum   (beta_sums),
      .pm_next         (beta_next)
  );

  // the first step of a window starts from its initial values, and the output recursion takes
  // over the training result in the cycle the training finishes
  wire window_first = phase_s1 == {PHASE_W{1'b0}};
  wire train_terminated = train_window_s1 == WINDOW_LAST;
  wire output_terminated = output_window_s1 == WINDOW_LAST;
  wire block_first = forward_valid_s1 && forward_window_s1 == {WINDOW_W{1'b0}};

  always @(posedge clk) begin
    if (tick) begin
      alpha_q <= (window_first && block_first) ? pm_terminated : alpha_next;
      if (window_first) begin
        train_q <= train_terminated ? pm_terminated : {PM_BUS_W{1'b0}};
        beta_q  <= output_terminated ? pm_terminated : train_next;
      end else begin
        train_q <= train_next;
        beta_q  <= beta_next;
      end
    end
  end

  // alpha store, two windows of one step per word
  wire [PM_BUS_W-1:0] alpha_stored;
  wire                alpha_perr;
  wire [ PHASE_W-1:0] phase_s2_reversed = PHASE_LAST - phase_s2;
  wire                fire = tick && output_valid_s2;

  pfd_ram_tp #(
      .DEPTH(ALPHA_DEPTH),
      .WIDTH(PM_BUS_W)
  ) u_alpha (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tick && forward_valid_s2),
      .wr_addr({alpha_bank_s2, phase_s2}),
      .wr_data(alpha_q),
      .rd_en  (fire),
      .rd_addr({!alpha_bank_s2, phase_s2_reversed}),
      .rd_data(alpha_stored),
      .perr   (alpha_perr)
  );

  // outputs of one step, taken when its alpha word arrives
  reg  [CANDIDATES*PM_W-1:0] sums_q;
  reg  [     LLR_PAIR_W-1:0] output_llr_s2;
  reg  [     LLR_PAIR_W-1:0] llr_q;
  reg  [         INFO_W-1:0] info_q;
  wire                       window_end = phase_s2 == PHASE_LAST;
  wire                       block_end = window_end && output_window_s2 == WINDOW_LAST;

  always @(posedge clk) begin
    if (tick) begin
      output_llr_s2 <= output_llr;
    end
    if (fire) begin
      sums_q <= beta_sums;
      llr_q  <= output_llr_s2;
      info_q <= {block_end, window_end, output_tag_s2, output_window_s2, phase_s2_reversed};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q <= 1'b0;
    end else begin
      fire_q <= fire;
    end
  end

  wire                 step_valid;
  wire [   INFO_W-1:0] step_info;
  wire [MESSAGE_W-1:0] step_hard;

  pfd_dec_out #(
      .INFO_W(INFO_W)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush_q),
      .in_valid      (fire_q),
      .in_mode       (lane_mode_q),
      .in_alpha      (alpha_stored),
      .in_sums       (sums_q),
      .in_llr        (llr_q),
      .in_info       (info_q),
      .branch_valid  (branch_valid),
      .branch_code   (branch_code),
      .branch_message(branch_message),
      .busy          (output_busy),
      .out_valid     (step_valid),
      .out_extrinsic (ext_data),
      .out_hard      (step_hard),
      .out_app       (ext_app),
      .out_info      (step_info)
  );

  wire [STEP_W-1:0] step = step_info[STEP_W-1:0];
  wire step_window_end = step_info[INFO_W-2];
  wire step_block_end = step_info[INFO_W-1];

  // hard decisions of a window into one word: bit i for step 32 w + i (QPSK), or bit 3 i + k for
  // message bit k of step 32 w + i (16-QAM)
  reg [WORD_W-1:0] word_q;
  reg [WORD_W-1:0] word_data_q;
  reg [WINDOW_W-1:0] word_index_q;
  reg [TAG_W-1:0] word_tag_q;
  reg word_last_q;
  reg word_mode_q;
  reg word_valid_q;
  wire [PHASE_W-1:0] step_phase = step[PHASE_W-1:0];
  wire [PFD_WIN-1:0] qpsk_bits;
  wire [WORD_W-1:0] qam_bits;

  genvar position;
  genvar message_bit;
  generate
    for (position = 0; position < PFD_WIN; position = position + 1) begin : g_position
      assign qpsk_bits[position] = step_hard[0] && step_phase == position;
      for (message_bit = 0; message_bit < MESSAGE_W; message_bit = message_bit + 1) begin : g_bit
        assign qam_bits[position*MESSAGE_W+message_bit] =
            step_hard[message_bit] && step_phase == position;
      end
    end
  endgenerate

  wire [WORD_W-1:0] word_next = word_q |
      (lane_mode_q ? qam_bits : {{(WORD_W - PFD_WIN) {1'b0}}, qpsk_bits});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q       <= {WORD_W{1'b0}};
      word_valid_q <= 1'b0;
    end else if (flush_q) begin
      word_q       <= {WORD_W{1'b0}};
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= step_valid && step_window_end;
      if (step_valid) begin
        word_q <= step_window_end ? {WORD_W{1'b0}} : word_next;
      end
    end
  end

  always @(posedge clk) begin
    if (step_valid && step_window_end) begin
      word_data_q  <= word_next;
      word_index_q <= step[STEP_W-1:PHASE_W];
      word_tag_q   <= step_info[STEP_W+:TAG_W];
      word_last_q  <= step_block_end;
      word_mode_q  <= lane_mode_q;
    end
  end

  // parity errors
  reg perr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= (|bank_perr) || alpha_perr;
    end
  end

  assign in_ready    = period_input;
  assign block_start = tick && start;
  assign lane_mode   = lane_mode_q;
  assign lane_idle   = idle;
  assign ext_valid   = step_valid && !flush_q;
  assign ext_step    = step;
  assign ext_tag     = step_info[STEP_W+:TAG_W];
  assign ext_last    = ext_valid && step_block_end;
  assign word_valid  = word_valid_q;
  assign word_index  = word_index_q;
  assign word_data   = word_data_q;
  assign word_tag    = word_tag_q;
  assign word_last   = word_last_q;
  assign word_mode   = word_mode_q;
  assign perr        = perr_q;

  wire unused_first_last = in_first ^ in_last;

endmodule
