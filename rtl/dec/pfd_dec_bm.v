module pfd_dec_bm (
    clk,
    enable,
    llr,
    candidate_codes,
    candidate_metric
);

  `include "pfd_defs.vh"

  // 1: every candidate names a set of code symbols and takes the largest metric among them
  // (merged parallel transitions), 0: every candidate names code bits 1:0 of one branch
  parameter integer MERGED = 0;

  localparam integer CANDIDATES = PFD_STATES_MAX * PFD_BRANCHES_MAX;
  localparam integer CODE_W = 4;
  localparam integer SYMBOLS = 1 << CODE_W;
  localparam integer QPSK_CODE_W = 2;
  localparam integer QPSK_SYMBOLS = 1 << QPSK_CODE_W;
  localparam integer METRIC_W = PFD_LLR_W + 1;
  localparam integer CODES_W = (MERGED != 0) ? SYMBOLS : QPSK_CODE_W;

  input wire clk;
  input wire enable;
  input wire [2*PFD_LLR_W-1:0] llr;
  input wire [CANDIDATES*CODES_W-1:0] candidate_codes;
  output wire [CANDIDATES*METRIC_W-1:0] candidate_metric;

  // symbol metrics: g = (c0 == 0 ? L0 : 0) + (c1 == 0 ? L1 : 0)
  wire signed [METRIC_W-1:0] llr0 = {llr[PFD_LLR_W-1], llr[PFD_LLR_W-1:0]};
  wire signed [METRIC_W-1:0] llr1 = {llr[2*PFD_LLR_W-1], llr[2*PFD_LLR_W-1:PFD_LLR_W]};
  wire signed [METRIC_W-1:0] symbol_metric[0:QPSK_SYMBOLS-1];

  assign symbol_metric[0] = llr0 + llr1;
  assign symbol_metric[1] = llr1;
  assign symbol_metric[2] = llr0;
  assign symbol_metric[3] = {METRIC_W{1'b0}};

  genvar candidate;

  generate
    if (MERGED != 0) begin : g_merged
      // largest metric of every subset of the four QPSK symbols, indexed by the subset mask
      reg signed [METRIC_W-1:0] subset_max  [0:SYMBOLS-1];
      reg signed [METRIC_W-1:0] subset_max_q[0:SYMBOLS-1];
      integer                   subset;
      integer                   top;

      always @* begin
        subset_max[0] = {METRIC_W{1'b0}};
        for (subset = 1; subset < SYMBOLS; subset = subset + 1) begin
          top = 0;
          if (subset >= 2) top = 1;
          if (subset >= 4) top = 2;
          if (subset >= 8) top = 3;
          if (subset == (1 << top)) begin
            subset_max[subset] = symbol_metric[top];
          end else if (subset_max[subset-(1<<top)] > symbol_metric[top]) begin
            subset_max[subset] = subset_max[subset-(1<<top)];
          end else begin
            subset_max[subset] = symbol_metric[top];
          end
        end
      end

      always @(posedge clk) begin
        if (enable) begin
          for (subset = 0; subset < SYMBOLS; subset = subset + 1) begin
            subset_max_q[subset] <= subset_max[subset];
          end
        end
      end

      // a QPSK branch metric sees code bits 0 and 1 only, so the set folds onto four symbols
      for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin : g_candidate
        wire [SYMBOLS-1:0] codes = candidate_codes[candidate*SYMBOLS+:SYMBOLS];
        wire [QPSK_SYMBOLS-1:0] folded = codes[3:0] | codes[7:4] | codes[11:8] | codes[15:12];
        assign candidate_metric[candidate*METRIC_W+:METRIC_W] = subset_max_q[folded];
      end

    end else begin : g_single
      reg signed [METRIC_W-1:0] symbol_metric_q[0:QPSK_SYMBOLS-1];
      integer                   symbol;

      always @(posedge clk) begin
        if (enable) begin
          for (symbol = 0; symbol < QPSK_SYMBOLS; symbol = symbol + 1) begin
            symbol_metric_q[symbol] <= symbol_metric[symbol];
          end
        end
      end

      for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin : g_candidate
        wire [QPSK_CODE_W-1:0] code = candidate_codes[candidate*QPSK_CODE_W+:QPSK_CODE_W];
        assign candidate_metric[candidate*METRIC_W+:METRIC_W] = symbol_metric_q[code];
      end
    end
  endgenerate

endmodule
