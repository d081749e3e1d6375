module pfd_dec_bm (
    clk,
    enable,
    mode,
    llr,
    candidate_codes,
    candidate_metric
);

  `include "pfd_defs.vh"

  // 1: every candidate names a set of code symbols and takes the largest metric among them
  // (merged parallel transitions), 0: every candidate names the code symbol of one branch
  parameter integer MERGED = 0;

  localparam integer CANDIDATES = PFD_STATES_MAX * PFD_BRANCHES_MAX;
  localparam integer CODE_W = 4;
  localparam integer SYMBOLS = 1 << CODE_W;
  localparam integer VALUE_W = PFD_LLR_W;
  localparam integer METRIC_W = PFD_LLR_W + 3;
  localparam integer DIFF_W = METRIC_W + 2;
  localparam integer CODES_W = (MERGED != 0) ? SYMBOLS : CODE_W;

  input wire clk;
  input wire enable;
  input wire mode;
  input wire [2*PFD_LLR_W-1:0] llr;
  input wire [CANDIDATES*CODES_W-1:0] candidate_codes;
  output wire [CANDIDATES*METRIC_W-1:0] candidate_metric;

  // constant functions run only at elaboration, so they are left out of coverage
  /* verilator coverage_off */
  // 16-QAM grid coordinates of a symbol value
  function integer grid_i(input integer value);
    begin
      case (value)
        0, 7, 11, 12: grid_i = -1;
        1, 6, 10, 13: grid_i = 1;
        2, 5, 9, 14: grid_i = -3;
        default: grid_i = 3;
      endcase
    end
  endfunction

  function integer grid_q(input integer value);
    begin
      case (value)
        0, 1, 4, 5: grid_q = -1;
        2, 3, 6, 7: grid_q = -3;
        8, 9, 12, 13: grid_q = 3;
        default: grid_q = 1;
      endcase
    end
  endfunction

  // weights of the first and second input in a metric: QPSK takes the LLR of every code bit that
  // is zero, folding code bits 3:2 away, and 16-QAM takes the grid coordinates
  function integer weight_first(input integer qam, input integer value);
    begin
      weight_first = (qam != 0) ? grid_i(value) : ((value & 1) == 0 ? 1 : 0);
    end
  endfunction

  function integer weight_second(input integer qam, input integer value);
    begin
      weight_second = (qam != 0) ? grid_q(value) : ((value & 2) == 0 ? 1 : 0);
    end
  endfunction

  function integer offset(input integer qam, input integer value);
    begin
      offset = (qam != 0) ? -8 * (grid_i(value) * grid_i(value) + grid_q(value) * grid_q(value)) :
          0;
    end
  endfunction
  /* verilator coverage_on */

  // inputs: QPSK L[2t], L[2t + 1], or 16-QAM MI, MQ
  wire signed [METRIC_W-1:0] first_metric = {
    {(METRIC_W - VALUE_W) {llr[VALUE_W-1]}}, llr[VALUE_W-1:0]
  };
  wire signed [METRIC_W-1:0] second_metric = {
    {(METRIC_W - VALUE_W) {llr[2*VALUE_W-1]}}, llr[2*VALUE_W-1:VALUE_W]
  };

  // symbol metrics
  wire [SYMBOLS*METRIC_W-1:0] symbol_metric;

  genvar symbol;
  genvar other;
  genvar candidate;

  generate
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_symbol
      localparam integer QPSK_A = weight_first(0, symbol);
      localparam integer QPSK_B = weight_second(0, symbol);
      localparam integer QAM_A = weight_first(1, symbol);
      localparam integer QAM_B = weight_second(1, symbol);
      localparam integer QAM_C = offset(1, symbol);
      localparam signed [METRIC_W-1:0] QPSK_A_W = QPSK_A[METRIC_W-1:0];
      localparam signed [METRIC_W-1:0] QPSK_B_W = QPSK_B[METRIC_W-1:0];
      localparam signed [METRIC_W-1:0] QAM_A_W = QAM_A[METRIC_W-1:0];
      localparam signed [METRIC_W-1:0] QAM_B_W = QAM_B[METRIC_W-1:0];
      localparam signed [METRIC_W-1:0] QAM_C_W = QAM_C[METRIC_W-1:0];

      wire signed [METRIC_W-1:0] qpsk_value = QPSK_A_W * first_metric + QPSK_B_W * second_metric;
      wire signed [METRIC_W-1:0] qam_value = QAM_A_W * first_metric + QAM_B_W * second_metric +
          QAM_C_W;

      assign symbol_metric[symbol*METRIC_W+:METRIC_W] = mode ? qam_value : qpsk_value;
    end

    if (MERGED != 0) begin : g_merged
      // stage 1: the metrics and every pairwise comparison, the lower symbol winning a tie
      reg [SYMBOLS*METRIC_W-1:0] symbol_metric_q;
      wire [SYMBOLS*SYMBOLS-1:0] beats;
      reg [SYMBOLS*SYMBOLS-1:0] beats_q;
      wire signed [DIFF_W-1:0] first = {
        {(DIFF_W - METRIC_W) {first_metric[METRIC_W-1]}}, first_metric
      };
      wire signed [DIFF_W-1:0] second = {
        {(DIFF_W - METRIC_W) {second_metric[METRIC_W-1]}}, second_metric
      };

      for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_row
        assign beats[symbol*SYMBOLS+symbol] = 1'b1;
        for (other = symbol + 1; other < SYMBOLS; other = other + 1) begin : g_pair
          localparam integer QPSK_A = weight_first(0, symbol) - weight_first(0, other);
          localparam integer QPSK_B = weight_second(0, symbol) - weight_second(0, other);
          localparam integer QAM_A = weight_first(1, symbol) - weight_first(1, other);
          localparam integer QAM_B = weight_second(1, symbol) - weight_second(1, other);
          localparam integer QAM_C = offset(1, symbol) - offset(1, other);
          localparam signed [DIFF_W-1:0] QPSK_A_W = QPSK_A[DIFF_W-1:0];
          localparam signed [DIFF_W-1:0] QPSK_B_W = QPSK_B[DIFF_W-1:0];
          localparam signed [DIFF_W-1:0] QAM_A_W = QAM_A[DIFF_W-1:0];
          localparam signed [DIFF_W-1:0] QAM_B_W = QAM_B[DIFF_W-1:0];
          localparam signed [DIFF_W-1:0] QAM_C_W = QAM_C[DIFF_W-1:0];

          // the difference of two metrics straight from the inputs, one adder deep
          wire signed [DIFF_W-1:0] qpsk_difference = QPSK_A_W * first + QPSK_B_W * second;
          wire signed [DIFF_W-1:0] qam_difference = QAM_A_W * first + QAM_B_W * second + QAM_C_W;
          wire signed [DIFF_W-1:0] difference = mode ? qam_difference : qpsk_difference;

          assign beats[symbol*SYMBOLS+other] = !difference[DIFF_W-1];
          assign beats[other*SYMBOLS+symbol] = difference[DIFF_W-1];
        end
      end

      always @(posedge clk) begin
        if (enable) begin
          symbol_metric_q <= symbol_metric;
          beats_q         <= beats;
        end
      end

      // stage 2: every candidate selects the winner among its symbols one-hot
      reg [CANDIDATES*METRIC_W-1:0] candidate_metric_q;

      for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin : g_candidate
        wire [ SYMBOLS-1:0] codes = candidate_codes[candidate*SYMBOLS+:SYMBOLS];
        wire [ SYMBOLS-1:0] select;
        reg  [METRIC_W-1:0] chosen;

        for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_select
          assign select[symbol] = codes[symbol] && (&(beats_q[symbol*SYMBOLS+:SYMBOLS] | ~codes));
        end

        integer symbol_index;
        always @* begin
          chosen = {METRIC_W{1'b0}};
          for (symbol_index = 0; symbol_index < SYMBOLS; symbol_index = symbol_index + 1) begin
            chosen = chosen | (symbol_metric_q[symbol_index*METRIC_W+:METRIC_W] &
                {METRIC_W{select[symbol_index]}});
          end
        end

        always @(posedge clk) begin
          if (enable) begin
            candidate_metric_q[candidate*METRIC_W+:METRIC_W] <= chosen;
          end
        end
      end

      assign candidate_metric = candidate_metric_q;

    end else begin : g_single
      reg [SYMBOLS*METRIC_W-1:0] symbol_metric_q;

      always @(posedge clk) begin
        if (enable) begin
          symbol_metric_q <= symbol_metric;
        end
      end

      for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin : g_candidate
        wire [CODE_W-1:0] code = candidate_codes[candidate*CODE_W+:CODE_W];
        assign candidate_metric[candidate*METRIC_W+:METRIC_W] =
            symbol_metric_q[code*METRIC_W+:METRIC_W];
      end
    end
  endgenerate

endmodule
