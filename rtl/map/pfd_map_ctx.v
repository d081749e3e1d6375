module pfd_map_ctx (
    clk,
    rst_n,
    sch_ctx_valid,
    sch_ctx_user,
    sch_ctx_q0,
    sch_ctx_var,
    sch_ctx_sh,
    ctx_scale,
    ctx_code,
    ctx_zero
);

  `include "pfd_defs.vh"

  localparam integer USER_W = 3;
  localparam integer PROD_W = PFD_VAR_W + PFD_GAIN_W;
  localparam integer DIFF_W = PROD_W + 1;
  localparam integer DEN_SHIFT = 19;
  localparam integer DEN_RAW_W = DIFF_W - DEN_SHIFT;
  localparam integer RECIP_E_W = 5;
  localparam integer SCALE_W = PFD_RECIP_W - 1;
  localparam integer SCALE_SHIFT = 17;
  localparam integer SCALE_PROD_W = PFD_RECIP_W + 16;
  localparam integer CODE_W = 6;
  localparam integer TAG_W = USER_W + PFD_SHIFT_W + 1;
  localparam integer TAG_DEPTH = 16;

  // LLR shift e + 16 - sh is coded as m = that + LEFT_MAX, so m = 0 is the largest left shift
  localparam integer DEN_MIN_BITS = $clog2(PFD_DEN_MIN + 1);
  localparam integer LEFT_MAX = (1 << PFD_SHIFT_W) - 1 - 16 - DEN_MIN_BITS;
  localparam integer CODE_BASE_VALUE = 16 + LEFT_MAX;
  localparam [CODE_W-1:0] CODE_BASE = CODE_BASE_VALUE[CODE_W-1:0];

  localparam integer ONE_FRAC = PFD_VAR_W - 1 + PFD_GAIN_FRAC;
  localparam [DIFF_W-1:0] ONE = {{(DIFF_W - ONE_FRAC - 1) {1'b0}}, 1'b1, {ONE_FRAC{1'b0}}};
  localparam [DEN_RAW_W-1:0] DEN_LOW = PFD_DEN_MIN[DEN_RAW_W-1:0];
  localparam [DEN_RAW_W-1:0] DEN_HIGH = {{(DEN_RAW_W - PFD_DEN_W) {1'b0}}, {PFD_DEN_W{1'b1}}};
  localparam [SCALE_PROD_W-1:0] K2R2 = {{(SCALE_PROD_W - 16) {1'b0}}, PFD_K2R2[15:0]};
  localparam [SCALE_PROD_W-1:0] SCALE_HALF = 1 << (SCALE_SHIFT - 1);

  input wire clk;
  input wire rst_n;
  input wire sch_ctx_valid;
  input wire [USER_W-1:0] sch_ctx_user;
  input wire [PFD_GAIN_W-1:0] sch_ctx_q0;
  input wire [PFD_VAR_W-1:0] sch_ctx_var;
  input wire [PFD_SHIFT_W-1:0] sch_ctx_sh;
  output wire [PFD_NU*SCALE_W-1:0] ctx_scale;
  output wire [PFD_NU*CODE_W-1:0] ctx_code;
  output wire [PFD_NU-1:0] ctx_zero;

  // capture
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg [PFD_GAIN_W-1:0] q0_s1;
  reg [PFD_VAR_W-1:0] var_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [TAG_W-1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [PROD_W-1:0] prod_s2;
  reg [PFD_DEN_W-1:0] den_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= sch_ctx_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // denominator 1 - var q0 at 18 fractional bits, clamped
  wire [DIFF_W-1:0] diff = ONE - {1'b0, prod_s2};
  wire [DEN_RAW_W-1:0] den_raw = diff[DIFF_W-1:DEN_SHIFT];
  wire [DEN_SHIFT-1:0] unused_den_fraction = diff[DEN_SHIFT-1:0];
  wire den_low = den_raw[DEN_RAW_W-1] || (den_raw < DEN_LOW);
  wire den_high = !den_raw[DEN_RAW_W-1] && (den_raw > DEN_HIGH);

  always @(posedge clk) begin
    if (sch_ctx_valid) begin
      q0_s1  <= sch_ctx_q0;
      var_s1 <= sch_ctx_var;
      tag_s1 <= {sch_ctx_user, sch_ctx_sh, sch_ctx_q0 == {PFD_GAIN_W{1'b0}}};
    end
    if (valid_s1) begin
      prod_s2 <= var_s1 * q0_s1;
      tag_s2  <= tag_s1;
    end
    if (valid_s2) begin
      den_s3 <= den_low ? DEN_LOW[PFD_DEN_W-1:0] : (den_high ? DEN_HIGH[PFD_DEN_W-1:0] :
          den_raw[PFD_DEN_W-1:0]);
      tag_s3 <= tag_s2;
    end
  end

  // reciprocal, its latency is covered by the tag queue
  wire recip_valid;
  wire [PFD_RECIP_W-1:0] recip_y;
  wire [RECIP_E_W-1:0] recip_e;

  pfd_slv_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_d     (den_s3),
      .out_valid(recip_valid),
      .out_y    (recip_y),
      .out_e    (recip_e)
  );

  wire tag_ready;
  wire tag_valid;
  wire [TAG_W-1:0] tag_out;
  wire [$clog2(TAG_DEPTH):0] unused_tag_count;

  pfd_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(TAG_W)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_ready (tag_ready),
      .in_data  (tag_s3),
      .out_valid(tag_valid),
      .out_ready(recip_valid),
      .out_data (tag_out),
      .count    (unused_tag_count)
  );

  wire unused_tag_flags = tag_ready || tag_valid;

  // scale C = rshr(K2R2 y, 17) and shift code
  wire [SCALE_PROD_W-1:0] scale_prod = K2R2 * {{(SCALE_PROD_W - PFD_RECIP_W) {1'b0}}, recip_y} +
      SCALE_HALF;
  wire [SCALE_SHIFT-1:0] unused_scale_fraction = scale_prod[SCALE_SHIFT-1:0];
  wire [SCALE_W-1:0] scale_new = scale_prod[SCALE_SHIFT+:SCALE_W];
  wire [CODE_W-1:0] code_new = CODE_BASE + {{(CODE_W - RECIP_E_W) {1'b0}}, recip_e} -
      {{(CODE_W - PFD_SHIFT_W) {1'b0}}, tag_out[1+:PFD_SHIFT_W]};
  wire [USER_W-1:0] user_new = tag_out[TAG_W-1-:USER_W];

  // one context per user
  reg [PFD_NU*SCALE_W-1:0] scale_q;
  reg [PFD_NU*CODE_W-1:0] code_q;
  reg [PFD_NU-1:0] zero_q;
  integer user;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= {(PFD_NU * SCALE_W) {1'b0}};
      code_q  <= {(PFD_NU * CODE_W) {1'b0}};
      zero_q  <= {PFD_NU{1'b1}};
    end else if (recip_valid) begin
      for (user = 0; user < PFD_NU; user = user + 1) begin
        if (user_new == user[USER_W-1:0]) begin
          scale_q[user*SCALE_W+:SCALE_W] <= scale_new;
          code_q[user*CODE_W+:CODE_W]    <= code_new;
          zero_q[user]                   <= tag_out[0];
        end
      end
    end
  end

  assign ctx_scale = scale_q;
  assign ctx_code  = code_q;
  assign ctx_zero  = zero_q;

endmodule
