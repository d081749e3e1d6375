module pfd_dec_trellis (
    clk,
    rst_n,
    wr_valid,
    wr_state,
    wr_branch,
    wr_data,
    rd_state,
    rd_branch,
    rd_data,
    branch_valid,
    branch_next,
    branch_message,
    branch_code,
    pred_valid,
    pred_source,
    pred_codes,
    ready,
    fail
);

  `include "pfd_defs.vh"

  // 0: the rate-1/2 (5,7) code, 1: the four-state code for 16-QAM
  parameter integer RESET_CODE = 0;

  localparam integer STATES = PFD_STATES_MAX;
  localparam integer WAYS = PFD_BRANCHES_MAX;
  localparam integer ENTRIES = STATES * WAYS;
  localparam integer STATE_W = 4;
  localparam integer WAY_W = 3;
  localparam integer INDEX_W = STATE_W + WAY_W;
  localparam integer MESSAGE_W = 3;
  localparam integer CODE_W = 4;
  localparam integer SYMBOLS = 1 << CODE_W;
  localparam integer COUNT_W = WAY_W + 1;
  localparam integer DATA_W = 16;

  // TRELLIS_DATA fields
  localparam integer FIELD_VALID = 0;
  localparam integer FIELD_NEXT = 4;
  localparam integer FIELD_MESSAGE = 8;
  localparam integer FIELD_CODE = 12;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [STATE_W-1:0] wr_state;
  input wire [WAY_W-1:0] wr_branch;
  input wire [DATA_W-1:0] wr_data;
  input wire [STATE_W-1:0] rd_state;
  input wire [WAY_W-1:0] rd_branch;
  output wire [DATA_W-1:0] rd_data;
  output wire [ENTRIES-1:0] branch_valid;
  output wire [ENTRIES*STATE_W-1:0] branch_next;
  output wire [ENTRIES*MESSAGE_W-1:0] branch_message;
  output wire [ENTRIES*CODE_W-1:0] branch_code;
  output wire [ENTRIES-1:0] pred_valid;
  output wire [ENTRIES*STATE_W-1:0] pred_source;
  output wire [ENTRIES*SYMBOLS-1:0] pred_codes;
  output wire ready;
  output wire fail;

  // reset entries
  function [DATA_W-1:0] reset_entry(input integer state, input integer way);
    reg valid;
    reg [STATE_W-1:0] next;
    reg [MESSAGE_W-1:0] message;
    reg [CODE_W-1:0] code;
    reg c0;
    reg c1;
    begin
      valid   = 1'b0;
      next    = {STATE_W{1'b0}};
      message = {MESSAGE_W{1'b0}};
      code    = {CODE_W{1'b0}};
      if (RESET_CODE == 0) begin
        // state 2 u[t-1] + u[t-2], branch u
        if (state < 4 && way < 2) begin
          c0      = way[0] ^ state[0];
          c1      = way[0] ^ state[1] ^ state[0];
          valid   = 1'b1;
          next    = {2'b00, way[0], state[1]};
          message = {2'b00, way[0]};
          code    = {2'b00, c1, c0};
        end
      end else begin
        // state y0[t] + 2 y0[t-1], branch {x3, x2, x1}, code {x3, x2, x1, y0}
        if (state < 4) begin
          valid   = 1'b1;
          next    = {2'b00, state[0], state[1] ^ way[0]};
          message = way[MESSAGE_W-1:0];
          code    = {way[MESSAGE_W-1:0], state[0]};
        end
      end
      reset_entry = {DATA_W{1'b0}};
      reset_entry[FIELD_VALID] = valid;
      reset_entry[FIELD_NEXT+:STATE_W] = next;
      reset_entry[FIELD_MESSAGE+:MESSAGE_W] = message;
      reset_entry[FIELD_CODE+:CODE_W] = code;
    end
  endfunction

  // entries
  reg  [          ENTRIES-1:0] valid_q;
  reg  [  ENTRIES*STATE_W-1:0] next_q;
  reg  [ENTRIES*MESSAGE_W-1:0] message_q;
  reg  [   ENTRIES*CODE_W-1:0] code_q;

  wire [          INDEX_W-1:0] wr_index = {wr_state, wr_branch};
  wire [          INDEX_W-1:0] rd_index = {rd_state, rd_branch};

  wire [   ENTRIES*DATA_W-1:0] reset_words;

  genvar constant_index;
  generate
    for (
        constant_index = 0; constant_index < ENTRIES; constant_index = constant_index + 1
    ) begin : g_reset
      assign reset_words[constant_index*DATA_W+:DATA_W] = reset_entry(
          constant_index / WAYS, constant_index % WAYS
      );
    end
  endgenerate

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        valid_q[entry] <= reset_words[entry*DATA_W+FIELD_VALID];
        next_q[entry*STATE_W+:STATE_W] <= reset_words[entry*DATA_W+FIELD_NEXT+:STATE_W];
        message_q[entry*MESSAGE_W+:MESSAGE_W] <= reset_words[entry*DATA_W+FIELD_MESSAGE+:MESSAGE_W];
        code_q[entry*CODE_W+:CODE_W] <= reset_words[entry*DATA_W+FIELD_CODE+:CODE_W];
      end
    end else if (wr_valid) begin
      valid_q[wr_index] <= wr_data[FIELD_VALID];
      next_q[wr_index*STATE_W+:STATE_W] <= wr_data[FIELD_NEXT+:STATE_W];
      message_q[wr_index*MESSAGE_W+:MESSAGE_W] <= wr_data[FIELD_MESSAGE+:MESSAGE_W];
      code_q[wr_index*CODE_W+:CODE_W] <= wr_data[FIELD_CODE+:CODE_W];
    end
  end

  // read port
  reg [DATA_W-1:0] rd_word;

  always @* begin
    rd_word = {DATA_W{1'b0}};
    rd_word[FIELD_VALID] = valid_q[rd_index];
    rd_word[FIELD_NEXT+:STATE_W] = next_q[rd_index*STATE_W+:STATE_W];
    rd_word[FIELD_MESSAGE+:MESSAGE_W] = message_q[rd_index*MESSAGE_W+:MESSAGE_W];
    rd_word[FIELD_CODE+:CODE_W] = code_q[rd_index*CODE_W+:CODE_W];
  end

  // registered, because the entries are spread over the unit and the read leaves it for pfd_ctl
  reg [DATA_W-1:0] rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= reset_words[DATA_W-1:0];
    end else begin
      rd_data_q <= rd_word;
    end
  end

  assign rd_data = rd_data_q;

  // predecessor build: entries in state order, each new source of a next state takes the next
  // predecessor slot and a parallel branch adds its code symbol to the source's slot
  reg dirty_q;
  reg scan_q;
  reg fail_q;
  reg [INDEX_W-1:0] scan_index_q;
  reg [STATES*COUNT_W-1:0] count_q;
  reg [ENTRIES-1:0] pred_valid_q;
  reg [ENTRIES*STATE_W-1:0] pred_source_q;
  reg [ENTRIES*SYMBOLS-1:0] pred_codes_q;

  wire [STATE_W-1:0] scan_state = scan_index_q[INDEX_W-1:WAY_W];
  wire scan_valid = valid_q[scan_index_q];
  wire [STATE_W-1:0] scan_next = next_q[scan_index_q*STATE_W+:STATE_W];
  wire [CODE_W-1:0] scan_code = code_q[scan_index_q*CODE_W+:CODE_W];
  wire [COUNT_W-1:0] scan_count = count_q[scan_next*COUNT_W+:COUNT_W];
  wire [WAY_W-1:0] last_slot = scan_count[WAY_W-1:0] - 1'b1;
  wire [WAY_W-1:0] free_slot = scan_count[WAY_W-1:0];
  wire [INDEX_W-1:0] last_index = {scan_next, last_slot};
  wire [INDEX_W-1:0] free_index = {scan_next, free_slot};
  wire                       same_source = (scan_count != {COUNT_W{1'b0}}) &&
      (pred_source_q[last_index*STATE_W+:STATE_W] == scan_state);
  wire slots_full = scan_count[COUNT_W-1];
  wire [SYMBOLS-1:0] scan_symbol = {{(SYMBOLS - 1) {1'b0}}, 1'b1} << scan_code;
  wire scan_done = scan_index_q == {INDEX_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q       <= 1'b1;
      scan_q        <= 1'b0;
      fail_q        <= 1'b0;
      scan_index_q  <= {INDEX_W{1'b0}};
      count_q       <= {(STATES * COUNT_W) {1'b0}};
      pred_valid_q  <= {ENTRIES{1'b0}};
      pred_source_q <= {(ENTRIES * STATE_W) {1'b0}};
      pred_codes_q  <= {(ENTRIES * SYMBOLS) {1'b0}};
    end else if (wr_valid) begin
      dirty_q <= 1'b1;
      scan_q  <= 1'b0;
    end else if (dirty_q) begin
      dirty_q       <= 1'b0;
      scan_q        <= 1'b1;
      fail_q        <= 1'b0;
      scan_index_q  <= {INDEX_W{1'b0}};
      count_q       <= {(STATES * COUNT_W) {1'b0}};
      pred_valid_q  <= {ENTRIES{1'b0}};
      pred_source_q <= {(ENTRIES * STATE_W) {1'b0}};
      pred_codes_q  <= {(ENTRIES * SYMBOLS) {1'b0}};
    end else if (scan_q) begin
      scan_index_q <= scan_index_q + 1'b1;
      if (scan_done) begin
        scan_q <= 1'b0;
      end
      if (scan_valid) begin
        if (same_source) begin
          pred_codes_q[last_index*SYMBOLS+:SYMBOLS] <=
              pred_codes_q[last_index*SYMBOLS+:SYMBOLS] | scan_symbol;
        end else if (slots_full) begin
          fail_q <= 1'b1;
        end else begin
          pred_valid_q[free_index] <= 1'b1;
          pred_source_q[free_index*STATE_W+:STATE_W] <= scan_state;
          pred_codes_q[free_index*SYMBOLS+:SYMBOLS] <= scan_symbol;
          count_q[scan_next*COUNT_W+:COUNT_W] <= scan_count + 1'b1;
        end
      end
    end
  end

  assign branch_valid   = valid_q;
  assign branch_next    = next_q;
  assign branch_message = message_q;
  assign branch_code    = code_q;
  assign pred_valid     = pred_valid_q;
  assign pred_source    = pred_source_q;
  assign pred_codes     = pred_codes_q;
  assign ready          = !dirty_q && !scan_q;
  assign fail           = fail_q;

endmodule
