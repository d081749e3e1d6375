module pfd_slv_recip (
    clk,
    rst_n,
    flush,
    in_valid,
    in_d,
    out_valid,
    out_y,
    out_e
);

  `include "pfd_defs.vh"

  localparam integer LATENCY = 3;
  localparam integer D_W = PFD_GAM_W;
  localparam integer SEED_W = 18;
  localparam integer Y_W = PFD_RECIP_W;
  localparam integer EXP_W = 5;
  localparam integer IDX_W = PFD_RECIP_IDX_W;
  localparam integer PROD_W = D_W + SEED_W + 1;
  localparam integer FINAL_W = SEED_W + Y_W;
  localparam [PROD_W-1:0] CORR_BIAS = {1'b1, {(PROD_W - 18) {1'b0}}, {17{1'b1}}};
  localparam [FINAL_W-1:0] Y_ROUND = 1 << 17;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [D_W-1:0] in_d;
  output wire out_valid;
  output reg [Y_W-1:0] out_y;
  output reg [EXP_W-1:0] out_e;

  // normalize and look up the seed
  reg [EXP_W-1:0] length;
  integer bit_index;

  always @(*) begin
    length = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < D_W; bit_index = bit_index + 1) begin
      if (in_d[bit_index]) length = bit_index[EXP_W-1:0] + 1'b1;
    end
  end

  wire [EXP_W-1:0] norm_shift = D_W[EXP_W-1:0] - length;
  wire [D_W-1:0] normalized = in_d << norm_shift;
  wire [SEED_W-1:0] seed;

  pfd_slv_recip_table u_table (
      .index(normalized[D_W-2-:IDX_W]),
      .seed (seed)
  );

  reg [LATENCY-1:0] valid_q;
  wire valid_s1 = valid_q[0];
  wire valid_s2 = valid_q[1];
  reg [D_W-1:0] norm_s1;
  reg [SEED_W-1:0] seed_s1;
  reg [SEED_W-1:0] seed_s2;
  reg [EXP_W-1:0] exp_s1;
  reg [EXP_W-1:0] exp_s2;
  reg [Y_W-1:0] corr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= {LATENCY{1'b0}};
    else if (flush) valid_q <= {LATENCY{1'b0}};
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];

  always @(posedge clk) begin
    if (in_valid) begin
      norm_s1 <= normalized;
      seed_s1 <= seed;
      exp_s1  <= length;
    end
  end

  // newton step, with 2^19 - (dn * y0 >> 17) folded into one product tree
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] corr_full = CORR_BIAS - norm_s1 * seed_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (valid_s1) begin
      corr_s2 <= corr_full[PROD_W-2-:Y_W];
      seed_s2 <= seed_s1;
      exp_s2  <= exp_s1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [FINAL_W-1:0] final_full = seed_s2 * corr_s2 + Y_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  // outputs hold until the next result
  always @(posedge clk) begin
    if (valid_s2) begin
      out_y <= final_full[FINAL_W-1-:Y_W];
      out_e <= exp_s2;
    end
  end

endmodule
