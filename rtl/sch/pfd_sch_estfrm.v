module pfd_sch_estfrm (
    clk,
    rst_n,
    ctl_enable,
    s_axis_est_tvalid,
    s_axis_est_tready,
    s_axis_est_tdata,
    s_axis_est_tuser,
    s_axis_est_tlast,
    job_valid,
    job_block,
    job_stop,
    job_waiting,
    slot_free,
    est_take,
    est_take_slot,
    est_done,
    est_code,
    est_age,
    est_captured,
    est_beat,
    rd_en,
    rd_slot,
    rd_addr,
    rd_h,
    slot_n0,
    slot_eh,
    perr
);

  `include "pfd_defs.vh"

  localparam integer DATA_W = 2 * PFD_EST_W;
  localparam integer WORD_W = PFD_PAIRS * DATA_W;
  localparam integer SHIFT_W = WORD_W - DATA_W;
  localparam integer PAIR_IDX_W = 5;
  localparam integer BEAT_IDX_W = PFD_LOG2N + PAIR_IDX_W;
  localparam integer CODE_W = 4;
  localparam integer AGE_W = 32;

  localparam [CODE_W-1:0] CODE_OK = PFD_ST_OK[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_MALFORMED = PFD_ST_MALFORMED[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_MISSING = PFD_ST_MISSING[CODE_W-1:0];
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = {BEAT_IDX_W{1'b1}};
  localparam [PAIR_IDX_W-1:0] LAST_PAIR = {PAIR_IDX_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire ctl_enable;
  input wire s_axis_est_tvalid;
  output wire s_axis_est_tready;
  input wire [DATA_W-1:0] s_axis_est_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_est_tuser;
  input wire s_axis_est_tlast;
  input wire job_valid;
  input wire [PFD_BLOCK_W-1:0] job_block;
  input wire job_stop;
  input wire job_waiting;
  input wire [1:0] slot_free;
  output wire est_take;
  output wire est_take_slot;
  output wire est_done;
  output wire [CODE_W-1:0] est_code;
  output wire [AGE_W-1:0] est_age;
  output wire est_captured;
  output wire est_beat;
  input wire rd_en;
  input wire rd_slot;
  input wire [PFD_LOG2N-1:0] rd_addr;
  output wire [WORD_W-1:0] rd_h;
  output wire [2*PFD_N0_W-1:0] slot_n0;
  output wire [2*PFD_EH_W-1:0] slot_eh;
  output wire perr;

  function [PFD_CHECK_W-1:0] number_check;
    input [PFD_BLOCK_W-1:0] number;
    integer position;
    reg [PFD_CHECK_W-1:0] crc;
    reg feedback;
    begin
      crc = {PFD_CHECK_W{1'b0}};
      for (position = PFD_BLOCK_W - 1; position >= 0; position = position - 1) begin
        feedback = crc[PFD_CHECK_W-1] ^ number[position];
        crc = {crc[PFD_CHECK_W-2:0], 1'b0};
        if (feedback) begin
          crc = crc ^ 8'h07;
        end
      end
      number_check = crc;
    end
  endfunction

  function [PFD_LOG2N-1:0] bitrev;
    input [PFD_LOG2N-1:0] value;
    integer position;
    begin
      bitrev = {PFD_LOG2N{1'b0}};
      for (position = 0; position < PFD_LOG2N; position = position + 1) begin
        bitrev[position] = value[PFD_LOG2N-1-position];
      end
    end
  endfunction

  // port register, so tready comes from a flop
  localparam integer BEAT_W = DATA_W + PFD_TUSER_W + 1;

  wire in_valid;
  wire in_ready;
  wire [BEAT_W-1:0] in_beat;

  pfd_skid #(
      .WIDTH(BEAT_W)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_est_tvalid),
      .in_ready (s_axis_est_tready),
      .in_data  ({s_axis_est_tlast, s_axis_est_tuser, s_axis_est_tdata}),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data (in_beat)
  );

  wire [DATA_W-1:0] in_data = in_beat[DATA_W-1:0];
  wire [PFD_TUSER_W-1:0] in_user = in_beat[DATA_W+:PFD_TUSER_W];
  wire in_last = in_beat[BEAT_W-1];

  // age of the beat on offer, counted from the port's handshake
  wire [AGE_W-1:0] in_age;

  pfd_skid_age #(
      .AGE_W(AGE_W)
  ) u_skid_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (s_axis_est_tvalid && s_axis_est_tready),
      .pop     (in_valid && in_ready),
      .head_age(in_age)
  );

  // start beat decode
  wire [PFD_BLOCK_W-1:0] beat_block = in_user[PFD_BLOCK_W:1];
  wire [PFD_CHECK_W-1:0] beat_check = in_user[PFD_TUSER_W-1:PFD_BLOCK_W+1];
  wire start_beat = in_user[0] && (number_check(beat_block) == beat_check);
  wire [PFD_BLOCK_W-1:0] block_diff = beat_block - job_block;
  wire block_same = (block_diff == {PFD_BLOCK_W{1'b0}});
  wire block_newer = !block_same && !block_diff[PFD_BLOCK_W-1];
  wire slot_available = |slot_free;
  wire free_slot = !slot_free[0];

  reg capture_q;
  reg slot_q;
  reg [BEAT_IDX_W-1:0] beat_q;
  reg [SHIFT_W-1:0] gather_q;
  reg [PFD_N0_W-1:0] n0_q[0:1];
  reg [PFD_EH_W-1:0] eh_q[0:1];

  // ready and decisions, new blocks are bound only while enabled. A stopped job is finished without
  // a look at the port, and a capture it cuts short leaves the rest of its block to be discarded.
  wire stop = job_valid && job_stop;
  wire ours = ctl_enable && in_valid && start_beat && job_valid && !stop;
  wire hold_wait = !capture_q && ours && block_same && !slot_available;
  wire hold_missing = !capture_q && ours && block_newer;
  wire hold_early = capture_q && in_valid && start_beat;
  wire hold_pending = !capture_q && ctl_enable && in_valid && start_beat && !job_valid && job_waiting;
  wire ready = !hold_wait && !hold_missing && !hold_early && !hold_pending && !stop;
  wire beat = in_valid && ready;
  wire take = beat && !capture_q && ours && block_same;
  wire capture_beat = beat && capture_q;
  wire last_expected = capture_beat && (beat_q == LAST_BEAT);
  wire ended_short = capture_beat && in_last && (beat_q != LAST_BEAT);
  wire take_short = take && in_last;
  wire done_ok = last_expected && in_last;
  wire done_long = last_expected && !in_last;
  wire finish = done_ok || done_long || ended_short || take_short || hold_missing || hold_early || stop;

  reg [CODE_W-1:0] code;

  always @* begin
    code = CODE_MALFORMED;
    if (done_ok) begin
      code = CODE_OK;
    end else if (hold_missing) begin
      code = CODE_MISSING;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      slot_q    <= 1'b0;
      beat_q    <= {BEAT_IDX_W{1'b0}};
    end else begin
      if (take) begin
        capture_q <= !in_last;
        slot_q    <= free_slot;
        beat_q    <= {BEAT_IDX_W{1'b0}};
      end else if (capture_q && finish) begin
        capture_q <= 1'b0;
      end else if (capture_beat) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // age of the block's latest captured beat
  reg [AGE_W-1:0] last_age_q;
  wire finish_taken = done_ok || done_long || ended_short || take_short;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_age_q <= {AGE_W{1'b0}};
    end else if (take || capture_beat) begin
      last_age_q <= (&in_age) ? in_age : in_age + 1'b1;
    end else if (!(&last_age_q)) begin
      last_age_q <= last_age_q + 1'b1;
    end
  end

  // noise record
  always @(posedge clk) begin
    if (take) begin
      n0_q[free_slot] <= in_data[PFD_N0_W-1:0];
      eh_q[free_slot] <= in_data[PFD_N0_W+:PFD_EH_W];
    end
  end

  // one subcarrier gathered into a word, user 0 antenna 0 in the low bits
  wire [PAIR_IDX_W-1:0] pair = beat_q[PAIR_IDX_W-1:0];
  wire write = capture_beat && (pair == LAST_PAIR);
  wire [PFD_LOG2N-1:0] write_addr = bitrev(beat_q[BEAT_IDX_W-1:PAIR_IDX_W]);
  wire [WORD_W-1:0] write_word = {in_data, gather_q};

  always @(posedge clk) begin
    if (capture_beat) begin
      gather_q <= {in_data, gather_q[SHIFT_W-1:DATA_W]};
    end
  end

  // estimate slots
  wire [WORD_W-1:0] slot_rdata[0:1];
  wire [1:0] slot_perr;
  reg read_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= 1'b0;
    end else if (rd_en) begin
      read_slot_q <= rd_slot;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire slot_write = write && (slot_q == slot);
      wire slot_read = rd_en && (rd_slot == slot);

      pfd_ram_sp #(
          .DEPTH(PFD_N),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (slot_write || slot_read),
          .we   (slot_write),
          .addr (slot_write ? write_addr : rd_addr),
          .wdata(write_word),
          .rdata(slot_rdata[slot]),
          .perr (slot_perr[slot])
      );

      assign slot_n0[slot*PFD_N0_W+:PFD_N0_W] = n0_q[slot];
      assign slot_eh[slot*PFD_EH_W+:PFD_EH_W] = eh_q[slot];
    end
  endgenerate

  assign in_ready = ready;
  assign est_take = take;
  assign est_take_slot = free_slot;
  assign est_done = finish;
  assign est_code = code;
  assign est_age = finish_taken ? in_age : last_age_q;
  assign est_captured = !hold_missing && !stop;
  assign est_beat = take || capture_beat || hold_wait;
  assign rd_h = slot_rdata[read_slot_q];
  assign perr = |slot_perr;

endmodule
