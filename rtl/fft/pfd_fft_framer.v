module pfd_fft_framer (
    clk,
    rst_n,
    enable,
    s_tvalid,
    s_tready,
    s_tdata,
    s_tuser,
    s_tlast,
    s_age,
    job_valid,
    job_block,
    job_prefix,
    job_slot,
    job_slot_free,
    job_stop,
    job_waiting,
    done,
    done_code,
    done_peak,
    done_age,
    capture_beat,
    start_wait,
    write_valid,
    write_slot,
    write_half,
    write_addr,
    write_data
);

  `include "pfd_defs.vh"

  localparam integer SAMPLE_W = 2 * PFD_SAMPLE_W;
  localparam integer PEAK_W = PFD_SAMPLE_W;
  localparam integer PREFIX_W = 8;
  localparam integer BEAT_COUNT_W = 11;
  localparam integer WORD_ADDR_W = PFD_LOG2N - 2;
  localparam integer CODE_W = 2;
  localparam integer AGE_W = 32;
  localparam [CODE_W-1:0] CODE_OK = 2'd0;
  localparam [CODE_W-1:0] CODE_MALFORMED = 2'd1;
  localparam [CODE_W-1:0] CODE_MISSING = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire s_tvalid;
  output wire s_tready;
  input wire [SAMPLE_W-1:0] s_tdata;
  input wire [PFD_TUSER_W-1:0] s_tuser;
  input wire s_tlast;
  input wire [AGE_W-1:0] s_age;
  input wire job_valid;
  input wire [PFD_BLOCK_W-1:0] job_block;
  input wire [PREFIX_W-1:0] job_prefix;
  input wire job_slot;
  input wire job_slot_free;
  input wire job_stop;
  input wire job_waiting;
  output reg done;
  output reg [CODE_W-1:0] done_code;
  output wire [PEAK_W-1:0] done_peak;
  output wire [AGE_W-1:0] done_age;
  output wire capture_beat;
  output wire start_wait;
  output wire write_valid;
  output wire write_slot;
  output wire write_half;
  output wire [WORD_ADDR_W-1:0] write_addr;
  output wire [2*SAMPLE_W-1:0] write_data;

  // start beat check: CRC-8 (0x07) of the block number, bit 15 first
  function [PFD_CHECK_W-1:0] number_check(input [PFD_BLOCK_W-1:0] number);
    integer bit_index;
    reg feedback;
    begin
      number_check = {PFD_CHECK_W{1'b0}};
      for (bit_index = PFD_BLOCK_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback     = number_check[PFD_CHECK_W-1] ^ number[bit_index];
        number_check = {number_check[PFD_CHECK_W-2:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
    end
  endfunction

  wire [PFD_BLOCK_W-1:0] beat_number;
  wire [PFD_CHECK_W-1:0] beat_check;
  wire                   start_beat;
  wire [PFD_BLOCK_W-1:0] number_ahead;
  wire                   number_match;
  wire                   number_newer;

  assign beat_number  = s_tuser[PFD_BLOCK_W:1];
  assign beat_check   = s_tuser[PFD_TUSER_W-1:PFD_BLOCK_W+1];
  assign start_beat   = s_tuser[0] && (beat_check == number_check(beat_number));
  assign number_ahead = beat_number - job_block;
  assign number_match = (number_ahead == {PFD_BLOCK_W{1'b0}});
  assign number_newer = !number_match && !number_ahead[PFD_BLOCK_W-1];

  // state
  reg                     capturing;
  reg  [BEAT_COUNT_W-1:0] beat_count;
  reg  [    PREFIX_W-1:0] prefix;
  reg                     slot;
  reg  [      PEAK_W-1:0] peak;
  reg  [    SAMPLE_W-1:0] even_sample;

  wire [BEAT_COUNT_W-1:0] prefix_wide;
  wire [BEAT_COUNT_W-1:0] last_beat;
  wire [BEAT_COUNT_W-1:0] sample_index;
  wire                    in_prefix;
  wire                    at_last_beat;
  wire                    bind_here;
  wire                    hold_beat;
  wire                    take_beat;
  wire                    bind_take;
  wire                    sample_beat;

  assign prefix_wide = {{(BEAT_COUNT_W - PREFIX_W) {1'b0}}, prefix};
  assign last_beat = prefix_wide + PFD_N[BEAT_COUNT_W-1:0] - 1'b1;
  assign sample_index = beat_count - prefix_wide;
  assign in_prefix = (beat_count < prefix_wide);
  assign at_last_beat = (beat_count == last_beat);

  // a start beat binds when it carries the job's number and the slot is free
  assign bind_here = !capturing && start_beat && enable && job_valid && number_match;

  // beats held for another look: a newer number ends the job, a start beat ends a capture, and
  // with no job to serve a start beat waits for the job that pfd_sch has not announced yet
  assign hold_beat = start_beat && (capturing || (enable && job_valid && (number_newer ||
      (number_match && !job_slot_free))) || (enable && !job_valid && job_waiting));

  // the job's start beat waits for its slot to be released
  assign start_wait = s_tvalid && start_beat && !capturing && enable && job_valid &&
      number_match && !job_slot_free;

  assign s_tready = !hold_beat;
  assign take_beat = s_tvalid && s_tready;
  assign bind_take = take_beat && bind_here && !job_stop;
  assign capture_beat = bind_take || (take_beat && capturing);
  assign sample_beat = take_beat && capturing && !in_prefix;

  // outcome of the job on this port
  always @* begin
    done      = 1'b0;
    done_code = CODE_OK;
    if (s_tvalid) begin
      if (capturing) begin
        if (start_beat) begin
          done      = 1'b1;
          done_code = CODE_MALFORMED;
        end else if (s_tlast || at_last_beat) begin
          done      = 1'b1;
          done_code = (s_tlast && at_last_beat) ? CODE_OK : CODE_MALFORMED;
        end
      end else if (start_beat && enable && job_valid && number_newer) begin
        done      = 1'b1;
        done_code = CODE_MISSING;
      end
    end
  end

  // peak of the block, including the sample that ends it
  wire [PEAK_W-1:0] magnitude_i;
  wire [PEAK_W-1:0] magnitude_q;
  wire [PEAK_W-1:0] magnitude;
  wire [PEAK_W-1:0] peak_next;

  assign magnitude_i = s_tdata[PFD_SAMPLE_W-1] ? (~s_tdata[PFD_SAMPLE_W-1:0] + 1'b1) :
      s_tdata[PFD_SAMPLE_W-1:0];
  assign magnitude_q = s_tdata[SAMPLE_W-1] ? (~s_tdata[SAMPLE_W-1:PFD_SAMPLE_W] + 1'b1) :
      s_tdata[SAMPLE_W-1:PFD_SAMPLE_W];
  assign magnitude = (magnitude_i > magnitude_q) ? magnitude_i : magnitude_q;
  assign peak_next = (sample_beat && magnitude > peak) ? magnitude : peak;
  assign done_peak = peak_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capturing  <= 1'b0;
      beat_count <= {BEAT_COUNT_W{1'b0}};
      prefix     <= {PREFIX_W{1'b0}};
      slot       <= 1'b0;
      peak       <= {PEAK_W{1'b0}};
    end else begin
      // a stopped job ends the capture, and the rest of its block is discarded as after an error
      if (job_stop) begin
        capturing <= 1'b0;
      end else if (bind_take) begin
        capturing  <= 1'b1;
        beat_count <= {{(BEAT_COUNT_W - 1) {1'b0}}, 1'b1};
        prefix     <= job_prefix;
        slot       <= job_slot;
        peak       <= {PEAK_W{1'b0}};
      end else if (done) begin
        capturing <= 1'b0;
      end else if (take_beat && capturing) begin
        beat_count <= beat_count + 1'b1;
        peak       <= peak_next;
      end
    end
  end

  // age of the block's latest captured beat, counted from the port's handshake
  reg [AGE_W-1:0] last_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_age <= {AGE_W{1'b0}};
    end else if (capture_beat) begin
      last_age <= (&s_age) ? s_age : s_age + 1'b1;
    end else if (!(&last_age)) begin
      last_age <= last_age + 1'b1;
    end
  end

  // a capture ends on a beat that it takes, or on a start beat that it leaves on the port
  assign done_age = (capturing && !start_beat) ? s_age : last_age;

  // two samples per word, the even one first
  always @(posedge clk) begin
    if (sample_beat && !sample_index[0]) begin
      even_sample <= s_tdata;
    end
  end

  assign write_valid = sample_beat && sample_index[0];
  assign write_slot  = slot;
  assign write_half  = sample_index[PFD_LOG2N-1];
  assign write_addr  = sample_index[PFD_LOG2N-2:1];
  assign write_data  = {s_tdata, even_sample};

endmodule
