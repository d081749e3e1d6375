module pfd_ilv_stream (
    clk,
    rst_n,
    flush,
    start,
    start_bank,
    start_base,
    start_words,
    start_pair,
    turn,
    want,
    read_bank,
    read_addr,
    fill_valid,
    fill_word,
    ready,
    take,
    data
);

  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer SLOTS = 16;
  localparam integer SLOT_W = 4;
  localparam integer WORD_W = SLOTS * POS_W;
  localparam integer ADDR_W = 8;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [BANK_W-1:0] start_bank;
  input wire [ADDR_W-1:0] start_base;
  input wire [ADDR_W-1:0] start_words;
  input wire start_pair;
  input wire turn;
  output wire want;
  output wire [BANK_W-1:0] read_bank;
  output wire [ADDR_W-1:0] read_addr;
  input wire fill_valid;
  input wire [WORD_W-1:0] fill_word;
  output wire ready;
  input wire take;
  output wire [2*POS_W-1:0] data;

  // walk
  reg  [ BANK_W-1:0] bank_q;
  reg  [ ADDR_W-1:0] addr_q;
  reg  [ ADDR_W-1:0] left_q;
  reg                pair_q;
  reg  [ SLOT_W-1:0] slot_q;

  // prefetched words, head first
  reg  [ WORD_W-1:0] head_q;
  reg  [ WORD_W-1:0] next_q;
  reg  [        1:0] count_q;
  reg                pending_q;
  reg  [2*POS_W-1:0] data_q;

  wire [ SLOT_W-1:0] slot_next = slot_q + (pair_q ? 4'd2 : 4'd1);
  wire               pop = take && slot_next == {SLOT_W{1'b0}};
  wire               issue = turn && want;
  wire [        1:0] kept = count_q - {1'b0, pop};

  assign want = left_q != {ADDR_W{1'b0}} && {1'b0, count_q} + {2'd0, pending_q} < 3'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q    <= {BANK_W{1'b0}};
      addr_q    <= {ADDR_W{1'b0}};
      left_q    <= {ADDR_W{1'b0}};
      pair_q    <= 1'b0;
      slot_q    <= {SLOT_W{1'b0}};
      count_q   <= 2'd0;
      pending_q <= 1'b0;
    end else if (flush) begin
      bank_q    <= {BANK_W{1'b0}};
      addr_q    <= {ADDR_W{1'b0}};
      left_q    <= {ADDR_W{1'b0}};
      pair_q    <= 1'b0;
      slot_q    <= {SLOT_W{1'b0}};
      count_q   <= 2'd0;
      pending_q <= 1'b0;
    end else begin
      if (start) begin
        bank_q <= start_bank;
        addr_q <= start_base;
        left_q <= start_words;
        pair_q <= start_pair;
        slot_q <= {SLOT_W{1'b0}};
      end else begin
        if (issue) begin
          addr_q <= addr_q + 1'b1;
          left_q <= left_q - 1'b1;
        end
        if (take) begin
          slot_q <= slot_next;
        end
      end
      count_q   <= kept + {1'b0, fill_valid};
      pending_q <= (pending_q && !fill_valid) || issue;
    end
  end

  // a word that comes back goes behind the words still held
  always @(posedge clk) begin
    if (pop && count_q == 2'd2) begin
      head_q <= next_q;
    end
    if (fill_valid && kept == 2'd0) begin
      head_q <= fill_word;
    end
    if (fill_valid && kept == 2'd1) begin
      next_q <= fill_word;
    end
    if (take) begin
      data_q <= {head_q[{slot_q[SLOT_W-1:1], 1'b1}*POS_W+:POS_W], head_q[slot_q*POS_W+:POS_W]};
    end
  end

  assign read_bank = bank_q;
  assign read_addr = addr_q;
  assign ready     = count_q != 2'd0;
  assign data      = data_q;

endmodule
