module pfd_map_llr (
    clk,
    rst_n,
    flush,
    ctx_scale,
    ctx_code,
    ctx_zero,
    ic_tz_valid,
    ic_tz_addr,
    ic_tz_user,
    ic_tz_data,
    ic_tz_last,
    map_llr_valid,
    map_llr_addr,
    map_llr_user,
    map_llr_data,
    map_llr_last
);

  `include "pfd_defs.vh"

  localparam integer ADDR_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;
  localparam integer PARTS = 4;
  localparam integer SCALE_W = PFD_RECIP_W - 1;
  localparam integer CODE_W = 6;
  localparam integer LEFT_MAX = 10;
  localparam integer PROD_W = PFD_Z_W + SCALE_W;
  localparam integer SCALED_W = PROD_W + LEFT_MAX + 1;
  localparam integer ROUNDED_W = SCALED_W - 1;
  localparam [CODE_W-1:0] CODE_MAX = ROUNDED_W[CODE_W-1:0];
  localparam [PFD_LLR_W-1:0] LLR_MAX = PFD_LLR_MAX[PFD_LLR_W-1:0];
  localparam [PFD_LLR_W-1:0] LLR_MIN = ~LLR_MAX + 1'b1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [PFD_NU*SCALE_W-1:0] ctx_scale;
  input wire [PFD_NU*CODE_W-1:0] ctx_code;
  input wire [PFD_NU-1:0] ctx_zero;
  input wire ic_tz_valid;
  input wire [ADDR_W-1:0] ic_tz_addr;
  input wire [USER_W-1:0] ic_tz_user;
  input wire [PFD_PAIR_W-1:0] ic_tz_data;
  input wire ic_tz_last;
  output wire map_llr_valid;
  output wire [ADDR_W-1:0] map_llr_addr;
  output wire [USER_W-1:0] map_llr_user;
  output wire [PARTS*PFD_LLR_W-1:0] map_llr_data;
  output wire map_llr_last;

  // capture with the user's context
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg [ADDR_W+USER_W:0] tag_s1;
  reg [ADDR_W+USER_W:0] tag_s2;
  reg [ADDR_W+USER_W:0] tag_s3;
  reg [PFD_PAIR_W-1:0] zt_s1;
  reg [SCALE_W-1:0] scale_s1;
  reg [CODE_W-1:0] code_s1;
  reg [CODE_W-1:0] code_s2;
  reg zero_s1;
  reg zero_s2;
  reg [PARTS*PFD_LLR_W-1:0] llr_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= ic_tz_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (ic_tz_valid) begin
      tag_s1   <= {ic_tz_last, ic_tz_user, ic_tz_addr};
      zt_s1    <= ic_tz_data;
      scale_s1 <= ctx_scale[ic_tz_user*SCALE_W+:SCALE_W];
      code_s1  <= ctx_code[ic_tz_user*CODE_W+:CODE_W];
      zero_s1  <= ctx_zero[ic_tz_user];
    end
    if (valid_s1) begin
      tag_s2  <= tag_s1;
      code_s2 <= (code_s1 > CODE_MAX) ? CODE_MAX : code_s1;
      zero_s2 <= zero_s1;
    end
    if (valid_s2) begin
      tag_s3 <= tag_s2;
    end
  end

  // ssat(rshr(v C, e + 16 - sh), 127) per part
  genvar part;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      wire signed [PFD_Z_W-1:0] value = zt_s1[part*PFD_Z_W+:PFD_Z_W];
      wire signed [  SCALE_W:0] scale = {1'b0, scale_s1};
      wire signed [ PROD_W-1:0] product = value * scale;

      reg signed  [ PROD_W-1:0] product_s2;

      always @(posedge clk) begin
        if (valid_s1) begin
          product_s2 <= product;
        end
      end

      wire signed [SCALED_W-1:0] scaled = {product_s2, {(LEFT_MAX + 1) {1'b0}}};
      wire [SCALED_W-1:0] shifted = scaled >>> code_s2;
      wire [ROUNDED_W-1:0] rounded = shifted[SCALED_W-1:1] + {{(ROUNDED_W - 1) {1'b0}}, shifted[0]};
      wire negative = rounded[ROUNDED_W-1];
      wire [ROUNDED_W-PFD_LLR_W-1:0] high_bits = rounded[ROUNDED_W-2:PFD_LLR_W-1];
      wire above = !negative && (high_bits != {(ROUNDED_W - PFD_LLR_W) {1'b0}});
      wire below = negative && ((high_bits != {(ROUNDED_W - PFD_LLR_W) {1'b1}}) ||
          (rounded[PFD_LLR_W-2:0] == {(PFD_LLR_W - 1) {1'b0}}));
      wire [PFD_LLR_W-1:0] llr = zero_s2 ? {PFD_LLR_W{1'b0}} :
          (above ? LLR_MAX : (below ? LLR_MIN : rounded[PFD_LLR_W-1:0]));

      always @(posedge clk) begin
        if (valid_s2) begin
          llr_s3[part*PFD_LLR_W+:PFD_LLR_W] <= llr;
        end
      end
    end
  endgenerate

  assign map_llr_valid = valid_s3;
  assign map_llr_addr  = tag_s3[ADDR_W-1:0];
  assign map_llr_user  = tag_s3[ADDR_W+:USER_W];
  assign map_llr_last  = tag_s3[ADDR_W+USER_W];
  assign map_llr_data  = llr_s3;

endmodule
