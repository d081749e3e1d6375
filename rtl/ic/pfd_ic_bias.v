module pfd_ic_bias (
    clk,
    rst_n,
    flush,
    sch_tz_valid,
    sch_tz_addr,
    sch_tz_user,
    sch_tz_z,
    sch_tz_vbar,
    sch_tz_q0,
    sch_tz_sh,
    sch_tz_last,
    ic_tz_valid,
    ic_tz_addr,
    ic_tz_user,
    ic_tz_data,
    ic_tz_last
);

  `include "pfd_defs.vh"

  localparam integer ADDR_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;
  localparam integer PARTS = 4;
  localparam integer VBAR_FRAC = PFD_SV_FRAC;
  localparam integer PROD_W = PFD_GAIN_W + PFD_SV_W;
  localparam integer SCALED_W = PROD_W + 1;
  localparam integer CODE_W = PFD_SHIFT_W + 1;
  localparam integer BIAS_W = PROD_W - VBAR_FRAC + 1;
  localparam integer SUM_W = BIAS_W + 1;
  localparam [CODE_W-1:0] CODE_BASE = VBAR_FRAC[CODE_W-1:0];
  localparam signed [PFD_Z_W-1:0] Z_MAX = {1'b0, {(PFD_Z_W - 1) {1'b1}}};
  localparam signed [PFD_Z_W-1:0] Z_MIN = {1'b1, {(PFD_Z_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sch_tz_valid;
  input wire [ADDR_W-1:0] sch_tz_addr;
  input wire [USER_W-1:0] sch_tz_user;
  input wire [PFD_PAIR_W-1:0] sch_tz_z;
  input wire [PFD_PAIR_W-1:0] sch_tz_vbar;
  input wire [PFD_GAIN_W-1:0] sch_tz_q0;
  input wire [PFD_SHIFT_W-1:0] sch_tz_sh;
  input wire sch_tz_last;
  output wire ic_tz_valid;
  output wire [ADDR_W-1:0] ic_tz_addr;
  output wire [USER_W-1:0] ic_tz_user;
  output wire [PFD_PAIR_W-1:0] ic_tz_data;
  output wire ic_tz_last;

  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;
  reg [ADDR_W+USER_W:0] tag_s1;
  reg [ADDR_W+USER_W:0] tag_s2;
  reg [ADDR_W+USER_W:0] tag_s3;
  reg [ADDR_W+USER_W:0] tag_s4;
  reg [PFD_PAIR_W-1:0] z_s1;
  reg [PFD_PAIR_W-1:0] z_s2;
  reg [PFD_PAIR_W-1:0] z_s3;
  reg [PFD_PAIR_W-1:0] vbar_s1;
  reg [PFD_GAIN_W-1:0] q0_s1;
  reg [CODE_W-1:0] code_s1;
  reg [CODE_W-1:0] code_s2;
  reg [PFD_PAIR_W-1:0] zt_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= sch_tz_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (sch_tz_valid) begin
      tag_s1  <= {sch_tz_last, sch_tz_user, sch_tz_addr};
      z_s1    <= sch_tz_z;
      vbar_s1 <= sch_tz_vbar;
      q0_s1   <= sch_tz_q0;
      code_s1 <= CODE_BASE + {1'b0, sch_tz_sh};
    end
    if (valid_s1) begin
      tag_s2  <= tag_s1;
      z_s2    <= z_s1;
      code_s2 <= code_s1;
    end
    if (valid_s2) begin
      tag_s3 <= tag_s2;
      z_s3   <= z_s2;
    end
    if (valid_s3) begin
      tag_s4 <= tag_s3;
    end
  end

  // q0 times the previous soft symbol, rounded by 14 + sh, added and saturated
  genvar part;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire signed [PFD_GAIN_W:0] q0 = {1'b0, q0_s1};
      wire signed [PFD_SV_W-1:0] vbar = vbar_s1[part*PFD_SV_W+:PFD_SV_W];
      wire signed [  PROD_W-1:0] product = q0 * vbar;

      reg signed  [  PROD_W-1:0] product_s2;

      always @(posedge clk) begin
        if (valid_s1) begin
          product_s2 <= product;
        end
      end

      wire signed [SCALED_W-1:0] scaled = {product_s2, 1'b0};
      wire [SCALED_W-1:0] shifted = scaled >>> code_s2;
      wire [BIAS_W-1:0] rounded = shifted[BIAS_W:1] + {{(BIAS_W - 1) {1'b0}}, shifted[0]};
      wire [SCALED_W-BIAS_W-2:0] unused_sign_copies = shifted[SCALED_W-1:BIAS_W+1];

      reg [BIAS_W-1:0] bias_s3;

      always @(posedge clk) begin
        if (valid_s2) begin
          bias_s3 <= rounded;
        end
      end

      wire [PFD_Z_W-1:0] z = z_s3[part*PFD_Z_W+:PFD_Z_W];
      wire [SUM_W-1:0] sum = {{(SUM_W - PFD_Z_W) {z[PFD_Z_W-1]}}, z} +
          {{(SUM_W - BIAS_W) {bias_s3[BIAS_W-1]}}, bias_s3};
      wire fits = sum[SUM_W-1:PFD_Z_W-1] == {(SUM_W - PFD_Z_W + 1) {sum[SUM_W-1]}};

      always @(posedge clk) begin
        if (valid_s3) begin
          zt_s4[part*PFD_Z_W+:PFD_Z_W] <= fits ? sum[PFD_Z_W-1:0] : (sum[SUM_W-1] ? Z_MIN : Z_MAX);
        end
      end
    end
  endgenerate

  assign ic_tz_valid = valid_s4;
  assign ic_tz_addr  = tag_s4[ADDR_W-1:0];
  assign ic_tz_user  = tag_s4[ADDR_W+:USER_W];
  assign ic_tz_last  = tag_s4[ADDR_W+USER_W];
  assign ic_tz_data  = zt_s4;

endmodule
