module pfd_fft_feed (
    clk,
    rst_n,
    flush,
    start,
    start_source,
    start_slot,
    start_antenna,
    start_shift,
    idle,
    gather_valid,
    gather_data,
    read_valid,
    read_slot,
    read_antenna,
    read_addr,
    read_half_0,
    read_half_1,
    engine_valid,
    engine_shift,
    engine_soft,
    engine_data
);

  `include "pfd_defs.vh"

  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer ADDR_W = PFD_LOG2N - 2;
  localparam integer ANT_W = 2;
  localparam integer IN_SHIFT_W = 4;
  localparam integer SAMPLE_W = 2 * PFD_SAMPLE_W;
  localparam integer WORD_W = 2 * SAMPLE_W;
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire start_source;
  input wire start_slot;
  input wire [ANT_W-1:0] start_antenna;
  input wire [IN_SHIFT_W-1:0] start_shift;
  output wire idle;
  input wire gather_valid;
  input wire [PFD_PAIR_W-1:0] gather_data;
  output wire read_valid;
  output wire read_slot;
  output wire [ANT_W-1:0] read_antenna;
  output wire [ADDR_W-1:0] read_addr;
  input wire [WORD_W-1:0] read_half_0;
  input wire [WORD_W-1:0] read_half_1;
  output reg engine_valid;
  output reg [IN_SHIFT_W-1:0] engine_shift;
  output reg engine_soft;
  output reg [PFD_PAIR_W-1:0] engine_data;

  reg                   slot_active;
  reg  [    BEAT_W-1:0] slot_beat;
  reg                   selected_slot;
  reg  [     ANT_W-1:0] selected_antenna;
  reg                   gather_active;
  reg  [    BEAT_W-1:0] gather_beat;
  reg  [IN_SHIFT_W-1:0] shift;
  reg                   soft_source;
  reg  [PFD_PAIR_W-1:0] odd_pair;

  wire                  slot_ending;
  wire                  gather_taken;
  wire                  gather_ending;
  wire                  take_start;
  wire                  slot_start;
  wire                  gather_start;

  assign slot_ending = slot_active && (slot_beat == LAST_BEAT);
  assign gather_taken = gather_active && gather_valid;
  assign gather_ending = gather_taken && (gather_beat == LAST_BEAT);
  assign idle = !flush && ((!slot_active && !gather_active) || slot_ending || gather_ending);
  assign take_start = start && idle;
  assign slot_start = take_start && !start_source;
  assign gather_start = take_start && start_source;

  // one read of both halves gives two beats, the next read goes out with the odd beat
  assign read_valid = slot_start || (slot_active && slot_beat[0] && !slot_ending);
  assign read_slot = slot_start ? start_slot : selected_slot;
  assign read_antenna = slot_start ? start_antenna : selected_antenna;
  assign read_addr = slot_start ? {ADDR_W{1'b0}} : (slot_beat[BEAT_W-1:1] + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active      <= 1'b0;
      slot_beat        <= {BEAT_W{1'b0}};
      selected_slot    <= 1'b0;
      selected_antenna <= {ANT_W{1'b0}};
      gather_active    <= 1'b0;
      gather_beat      <= {BEAT_W{1'b0}};
      shift            <= {IN_SHIFT_W{1'b0}};
      soft_source      <= 1'b0;
      engine_valid     <= 1'b0;
      engine_shift     <= {IN_SHIFT_W{1'b0}};
      engine_soft      <= 1'b0;
    end else if (flush) begin
      slot_active      <= 1'b0;
      slot_beat        <= {BEAT_W{1'b0}};
      selected_slot    <= 1'b0;
      selected_antenna <= {ANT_W{1'b0}};
      gather_active    <= 1'b0;
      gather_beat      <= {BEAT_W{1'b0}};
      shift            <= {IN_SHIFT_W{1'b0}};
      soft_source      <= 1'b0;
      engine_valid     <= 1'b0;
      engine_shift     <= {IN_SHIFT_W{1'b0}};
      engine_soft      <= 1'b0;
    end else begin
      if (slot_active) begin
        slot_beat <= slot_beat + 1'b1;
      end
      if (slot_start) begin
        slot_active      <= 1'b1;
        selected_slot    <= start_slot;
        selected_antenna <= start_antenna;
      end else if (slot_ending) begin
        slot_active <= 1'b0;
      end

      if (gather_taken) begin
        gather_beat <= gather_beat + 1'b1;
      end
      if (gather_start) begin
        gather_active <= 1'b1;
      end else if (gather_ending) begin
        gather_active <= 1'b0;
      end

      if (take_start) begin
        shift <= start_shift;
        soft_source <= start_source;
      end
      engine_valid <= slot_active || gather_taken;
      engine_shift <= shift;
      engine_soft  <= soft_source;
    end
  end

  // lane 0 carries the sample of the first half, lane 1 the one 512 later
  always @(posedge clk) begin
    if (slot_active && !slot_beat[0]) begin
      odd_pair <= {read_half_1[WORD_W-1:SAMPLE_W], read_half_0[WORD_W-1:SAMPLE_W]};
    end
    if (slot_active) begin
      engine_data <= slot_beat[0] ? odd_pair :
          {read_half_1[SAMPLE_W-1:0], read_half_0[SAMPLE_W-1:0]};
    end else if (gather_taken) begin
      engine_data <= gather_data;
    end
  end

endmodule
