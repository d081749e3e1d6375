module pfd_dec_acs (
    pm,
    candidate_valid,
    candidate_source,
    candidate_metric,
    candidate_sum,
    pm_next
);

  `include "pfd_defs.vh"

  parameter integer METRIC_W = PFD_LLR_W + 1;

  localparam integer STATES = PFD_STATES_MAX;
  localparam integer INPUTS = PFD_BRANCHES_MAX;
  localparam integer STATE_W = 4;
  localparam integer PM_W = PFD_PM_W;
  localparam integer CANDIDATES = STATES * INPUTS;

  input wire [STATES*PM_W-1:0] pm;
  input wire [CANDIDATES-1:0] candidate_valid;
  input wire [CANDIDATES*STATE_W-1:0] candidate_source;
  input wire [CANDIDATES*METRIC_W-1:0] candidate_metric;
  output wire [CANDIDATES*PM_W-1:0] candidate_sum;
  output wire [STATES*PM_W-1:0] pm_next;

  // one-hot winners of every state, kept at this level for the checker
  wire [CANDIDATES-1:0] select;

  genvar state;
  genvar slot;
  genvar other;

  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_state
      wire [  INPUTS*PM_W-1:0] sums;
      wire [INPUTS*INPUTS-1:0] beats;
      wire [       INPUTS-1:0] valid = candidate_valid[state*INPUTS+:INPUTS];
      reg  [         PM_W-1:0] chosen;

      // add
      for (slot = 0; slot < INPUTS; slot = slot + 1) begin : g_add
        localparam integer INDEX = state * INPUTS + slot;
        wire [ STATE_W-1:0] source = candidate_source[INDEX*STATE_W+:STATE_W];
        wire [METRIC_W-1:0] metric = candidate_metric[INDEX*METRIC_W+:METRIC_W];
        wire [    PM_W-1:0] base = pm[source*PM_W+:PM_W];

        assign sums[slot*PM_W+:PM_W] = base + {{(PM_W - METRIC_W) {metric[METRIC_W-1]}}, metric};
        assign candidate_sum[INDEX*PM_W+:PM_W] = sums[slot*PM_W+:PM_W];
      end

      // compare all pairs on the wrapped difference, ties go to the lower slot
      for (slot = 0; slot < INPUTS; slot = slot + 1) begin : g_row
        assign beats[slot*INPUTS+slot] = 1'b1;
        for (other = slot + 1; other < INPUTS; other = other + 1) begin : g_pair
          wire [PM_W-1:0] difference = sums[slot*PM_W+:PM_W] - sums[other*PM_W+:PM_W];
          assign beats[slot*INPUTS+other] = !difference[PM_W-1];
          assign beats[other*INPUTS+slot] = difference[PM_W-1];
        end
      end

      // select
      for (slot = 0; slot < INPUTS; slot = slot + 1) begin : g_select
        assign select[state*INPUTS+slot] = valid[slot] && (&(beats[slot*INPUTS+:INPUTS] | ~valid));
      end

      integer input_index;
      always @* begin
        chosen = {PM_W{1'b0}};
        for (input_index = 0; input_index < INPUTS; input_index = input_index + 1) begin
          chosen = chosen | (sums[input_index*PM_W+:PM_W] &
              {PM_W{select[state*INPUTS+input_index]}});
        end
      end

      assign pm_next[state*PM_W+:PM_W] = chosen;
    end
  endgenerate

endmodule
