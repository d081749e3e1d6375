module pfd_dec_out (
    clk,
    rst_n,
    flush,
    in_valid,
    in_mode,
    in_alpha,
    in_sums,
    in_llr,
    in_info,
    branch_valid,
    branch_code,
    branch_message,
    busy,
    out_valid,
    out_extrinsic,
    out_hard,
    out_app,
    out_info
);

  `include "pfd_defs.vh"

  // side information carried alongside every step (step, user, flags)
  parameter integer INFO_W = 16;

  localparam integer STATES = PFD_STATES_MAX;
  localparam integer BRANCHES = PFD_STATES_MAX * PFD_BRANCHES_MAX;
  localparam integer PM_W = PFD_PM_W;
  localparam integer LLR_W = PFD_LLR_W;
  localparam integer DIFF_W = PM_W + 1;
  localparam integer CODE_W = 4;
  localparam integer SYMBOLS = 1 << CODE_W;
  localparam integer MESSAGE_W = 3;
  localparam integer APP_W = PFD_APP_W;
  localparam [APP_W-1:0] APP_MAX = {APP_W{1'b1}};
  localparam integer CLASSES = 6;
  // register after tree levels 2 and 5 of 7
  localparam integer TREE_CUTS = 18;
  localparam integer LLR_HIGH_VALUE = PFD_LLR_MAX;
  localparam integer LLR_LOW_VALUE = -PFD_LLR_MAX;
  localparam [LLR_W-1:0] LLR_HIGH = LLR_HIGH_VALUE[LLR_W-1:0];
  localparam [LLR_W-1:0] LLR_LOW = LLR_LOW_VALUE[LLR_W-1:0];
  localparam signed [DIFF_W-1:0] DIFF_HIGH = LLR_HIGH_VALUE[DIFF_W-1:0];
  localparam signed [DIFF_W-1:0] DIFF_LOW = LLR_LOW_VALUE[DIFF_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire in_mode;
  input wire [STATES*PM_W-1:0] in_alpha;
  input wire [BRANCHES*PM_W-1:0] in_sums;
  input wire [2*LLR_W-1:0] in_llr;
  input wire [INFO_W-1:0] in_info;
  input wire [BRANCHES-1:0] branch_valid;
  input wire [BRANCHES*CODE_W-1:0] branch_code;
  input wire [BRANCHES*MESSAGE_W-1:0] branch_message;
  output wire busy;
  output wire out_valid;
  output wire [2*LLR_W-1:0] out_extrinsic;
  output wire [MESSAGE_W-1:0] out_hard;
  output wire [SYMBOLS*APP_W-1:0] out_app;
  output wire [INFO_W-1:0] out_info;

  // branch metrics m(b) = alpha[t][s] + (g[t](b) + beta[t+1][s'])
  wire [BRANCHES*PM_W-1:0] metric;
  wire [BRANCHES*CLASSES-1:0] member;
  wire [BRANCHES*SYMBOLS-1:0] carrier;

  genvar branch;
  genvar class_index;
  genvar symbol;

  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : g_branch
      localparam integer SOURCE = branch / PFD_BRANCHES_MAX;
      wire [CODE_W-1:0] code = branch_code[branch*CODE_W+:CODE_W];
      wire [MESSAGE_W-1:0] message = branch_message[branch*MESSAGE_W+:MESSAGE_W];
      wire first = in_mode ? message[1] : code[0];
      wire second = in_mode ? message[2] : code[1];

      assign metric[branch*PM_W+:PM_W] = in_alpha[SOURCE*PM_W+:PM_W] + in_sums[branch*PM_W+:PM_W];

      // classes: c0 = 0, c0 = 1, c1 = 0, c1 = 1 (16-QAM: u1 and u2), u0 = 0, u0 = 1
      assign member[0*BRANCHES+branch] = branch_valid[branch] && !first;
      assign member[1*BRANCHES+branch] = branch_valid[branch] && first;
      assign member[2*BRANCHES+branch] = branch_valid[branch] && !second;
      assign member[3*BRANCHES+branch] = branch_valid[branch] && second;
      assign member[4*BRANCHES+branch] = branch_valid[branch] && !message[0];
      assign member[5*BRANCHES+branch] = branch_valid[branch] && message[0];

      // 16-QAM code symbol classes
      for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_carrier
        assign carrier[symbol*BRANCHES+branch] = in_mode && branch_valid[branch] && code == symbol;
      end
    end

    // class maxima
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      wire [PM_W-1:0] largest;
      wire            largest_valid;

      pfd_dec_maxtree #(
          .INPUTS(BRANCHES),
          .WIDTH (PM_W),
          .CUTS  (TREE_CUTS)
      ) u_tree (
          .clk      (clk),
          .values   (metric),
          .valid    (member[class_index*BRANCHES+:BRANCHES]),
          .max_value(largest),
          .max_valid(largest_valid)
      );
    end

    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_symbol
      wire [PM_W-1:0] largest;
      wire            largest_valid;

      pfd_dec_maxtree #(
          .INPUTS(BRANCHES),
          .WIDTH (PM_W),
          .CUTS  (TREE_CUTS)
      ) u_tree (
          .clk      (clk),
          .values   (metric),
          .valid    (carrier[symbol*BRANCHES+:BRANCHES]),
          .max_value(largest),
          .max_valid(largest_valid)
      );
    end
  endgenerate

  // a posteriori values as wrapped differences, zero where a class has no branch
  function [PM_W-1:0] app_of(input [PM_W-1:0] zero_max, input zero_valid, input [PM_W-1:0] one_max,
                             input one_valid);
    begin
      app_of = (zero_valid && one_valid) ? zero_max - one_max : {PM_W{1'b0}};
    end
  endfunction

  wire [PM_W-1:0] app0 = app_of(
      g_class[0].largest, g_class[0].largest_valid, g_class[1].largest, g_class[1].largest_valid
  );
  wire [PM_W-1:0] app1 = app_of(
      g_class[2].largest, g_class[2].largest_valid, g_class[3].largest, g_class[3].largest_valid
  );
  wire [PM_W-1:0] message_app = app_of(
      g_class[4].largest, g_class[4].largest_valid, g_class[5].largest, g_class[5].largest_valid
  );

  // side pipeline
  reg [3:0] valid_q;
  reg [INFO_W-1:0] info_s1;
  reg [INFO_W-1:0] info_s2;
  reg [INFO_W-1:0] info_s3;
  reg [INFO_W-1:0] info_s4;
  reg [2*LLR_W-1:0] llr_s1;
  reg [2*LLR_W-1:0] llr_s2;
  reg [2*LLR_W-1:0] llr_s3;
  reg [PM_W-1:0] app0_s3;
  reg [PM_W-1:0] app1_s3;
  reg hard_s3;
  reg [MESSAGE_W-1:0] hard_s4;
  reg [2*LLR_W-1:0] extrinsic_s4;
  reg [PM_W-1:0] zero_max_s3;
  reg zero_valid_s3;
  reg [PM_W-1:0] one_max_s3;
  reg one_valid_s3;
  reg [SYMBOLS*PM_W-1:0] symbol_max_s3;
  reg [SYMBOLS-1:0] symbol_valid_s3;
  reg [SYMBOLS*APP_W-1:0] app_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 4'd0;
    end else if (flush) begin
      valid_q <= 4'd0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    info_s1 <= in_info;
    info_s2 <= info_s1;
    info_s3 <= info_s2;
    info_s4 <= info_s3;
    llr_s1 <= in_llr;
    llr_s2 <= llr_s1;
    llr_s3 <= llr_s2;
    app0_s3 <= app0;
    app1_s3 <= app1;
    hard_s3 <= message_app[PM_W-1];
    hard_s4 <= {in_mode && app1_s3[PM_W-1], in_mode && app0_s3[PM_W-1], hard_s3};
    zero_max_s3 <= g_class[4].largest;
    zero_valid_s3 <= g_class[4].largest_valid;
    one_max_s3 <= g_class[5].largest;
    one_valid_s3 <= g_class[5].largest_valid;
  end

  generate
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_symbol_s3
      always @(posedge clk) begin
        symbol_max_s3[symbol*PM_W+:PM_W] <= g_symbol[symbol].largest;
        symbol_valid_s3[symbol] <= g_symbol[symbol].largest_valid;
      end
    end
  endgenerate

  // code symbol a posteriori values P(c) = min(1023, best - best of c), 1023 where no branch
  // carries c, and zero in QPSK blocks
  wire [PM_W-1:0] best_difference = zero_max_s3 - one_max_s3;
  wire best_one = one_valid_s3 && (!zero_valid_s3 || best_difference[PM_W-1]);
  wire [PM_W-1:0] best = best_one ? one_max_s3 : zero_max_s3;

  generate
    for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_app
      wire [PM_W-1:0] distance = best - symbol_max_s3[symbol*PM_W+:PM_W];
      wire saturated = !symbol_valid_s3[symbol] || (|distance[PM_W-1:APP_W]);

      always @(posedge clk) begin
        if (!in_mode) begin
          app_s4[symbol*APP_W+:APP_W] <= {APP_W{1'b0}};
        end else if (saturated) begin
          app_s4[symbol*APP_W+:APP_W] <= APP_MAX;
        end else begin
          app_s4[symbol*APP_W+:APP_W] <= distance[APP_W-1:0];
        end
      end
    end
  endgenerate

  // extrinsic values X = ssat(A - L, 127)
  function [LLR_W-1:0] extrinsic_of(input [PM_W-1:0] app, input [LLR_W-1:0] llr);
    reg signed [DIFF_W-1:0] difference;
    begin
      difference = $signed({app[PM_W-1], app}) - $signed({{(DIFF_W - LLR_W) {llr[LLR_W-1]}}, llr});
      if (difference > DIFF_HIGH) begin
        extrinsic_of = LLR_HIGH;
      end else if (difference < DIFF_LOW) begin
        extrinsic_of = LLR_LOW;
      end else begin
        extrinsic_of = difference[LLR_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (in_mode) begin
      extrinsic_s4 <= {(2 * LLR_W) {1'b0}};
    end else begin
      extrinsic_s4[0+:LLR_W]     <= extrinsic_of(app0_s3, llr_s3[0+:LLR_W]);
      extrinsic_s4[LLR_W+:LLR_W] <= extrinsic_of(app1_s3, llr_s3[LLR_W+:LLR_W]);
    end
  end

  assign busy          = in_valid || (|valid_q);
  assign out_valid     = valid_q[3];
  assign out_extrinsic = extrinsic_s4;
  assign out_hard      = hard_s4;
  assign out_app       = app_s4;
  assign out_info      = info_s4;

endmodule
