module pfd_dec_out (
    clk,
    rst_n,
    in_valid,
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
  localparam integer QPSK_CODE_W = 2;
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
  input wire in_valid;
  input wire [STATES*PM_W-1:0] in_alpha;
  input wire [BRANCHES*PM_W-1:0] in_sums;
  input wire [2*LLR_W-1:0] in_llr;
  input wire [INFO_W-1:0] in_info;
  input wire [BRANCHES-1:0] branch_valid;
  input wire [BRANCHES*QPSK_CODE_W-1:0] branch_code;
  input wire [BRANCHES-1:0] branch_message;
  output wire busy;
  output wire out_valid;
  output wire [2*LLR_W-1:0] out_extrinsic;
  output wire out_hard;
  output wire [INFO_W-1:0] out_info;

  // branch metrics m(b) = alpha[t][s] + (g[t](b) + beta[t+1][s'])
  wire [BRANCHES*PM_W-1:0] metric;
  wire [BRANCHES*CLASSES-1:0] member;

  genvar branch;
  genvar class_index;

  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : g_branch
      localparam integer SOURCE = branch / PFD_BRANCHES_MAX;
      wire [QPSK_CODE_W-1:0] code = branch_code[branch*QPSK_CODE_W+:QPSK_CODE_W];

      assign metric[branch*PM_W+:PM_W] = in_alpha[SOURCE*PM_W+:PM_W] + in_sums[branch*PM_W+:PM_W];

      // classes: c0 = 0, c0 = 1, c1 = 0, c1 = 1, u = 0, u = 1
      assign member[0*BRANCHES+branch] = branch_valid[branch] && !code[0];
      assign member[1*BRANCHES+branch] = branch_valid[branch] && code[0];
      assign member[2*BRANCHES+branch] = branch_valid[branch] && !code[1];
      assign member[3*BRANCHES+branch] = branch_valid[branch] && code[1];
      assign member[4*BRANCHES+branch] = branch_valid[branch] && !branch_message[branch];
      assign member[5*BRANCHES+branch] = branch_valid[branch] && branch_message[branch];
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
  reg hard_s4;
  reg [2*LLR_W-1:0] extrinsic_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
    llr_s1  <= in_llr;
    llr_s2  <= llr_s1;
    llr_s3  <= llr_s2;
    app0_s3 <= app0;
    app1_s3 <= app1;
    hard_s3 <= message_app[PM_W-1];
    hard_s4 <= hard_s3;
  end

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
    extrinsic_s4[0+:LLR_W]     <= extrinsic_of(app0_s3, llr_s3[0+:LLR_W]);
    extrinsic_s4[LLR_W+:LLR_W] <= extrinsic_of(app1_s3, llr_s3[LLR_W+:LLR_W]);
  end

  assign busy          = in_valid || (|valid_q);
  assign out_valid     = valid_q[3];
  assign out_extrinsic = extrinsic_s4;
  assign out_hard      = hard_s4;
  assign out_info      = info_s4;

endmodule
