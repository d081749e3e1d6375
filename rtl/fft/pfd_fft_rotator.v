module pfd_fft_rotator #(
    parameter integer WIDTH = 19,
    parameter integer SPLIT = 8,
    parameter integer CONJ  = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               in_valid,
    input  wire [        8:0] in_index,
    input  wire [4*WIDTH-1:0] in_data,
    output reg                out_valid,
    output reg  [        8:0] out_index,
    output wire [4*WIDTH-1:0] out_data
);

  localparam integer EXP_W = 10;
  localparam integer SCALE = 8 - SPLIT;

  // beats arrive in index order, so the exponents of the next beat are looked up ahead and the
  // twiddle tables start from registers
  reg  [      8:0] next_index;
  reg  [EXP_W-1:0] exponent_0;
  reg  [EXP_W-1:0] exponent_1;
  wire [      8:0] following_index;
  wire [EXP_W-1:0] stride;
  wire [EXP_W-1:0] following_exponent_0;
  wire [EXP_W-1:0] following_exponent_1;

  assign following_index = next_index + 1'b1;

  // exponents: quarter order 0, 2, 1, 3 of the block on lanes 0 and 1
  generate
    if (SCALE > 0) begin : g_scaled
      assign stride = {{(EXP_W - SPLIT) {1'b0}}, following_index[SPLIT-1:0]} << SCALE;
    end else begin : g_unscaled
      assign stride = {{(EXP_W - SPLIT) {1'b0}}, following_index[SPLIT-1:0]};
    end
  endgenerate

  assign following_exponent_0 = following_index[SPLIT] ? stride : {EXP_W{1'b0}};
  assign following_exponent_1 = following_index[SPLIT] ? (stride + (stride << 1)) : (stride << 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index <= 9'd0;
      exponent_0 <= {EXP_W{1'b0}};
      exponent_1 <= {EXP_W{1'b0}};
    end else if (flush) begin
      next_index <= 9'd0;
      exponent_0 <= {EXP_W{1'b0}};
      exponent_1 <= {EXP_W{1'b0}};
    end else if (in_valid) begin
      next_index <= following_index;
      exponent_0 <= following_exponent_0;
      exponent_1 <= following_exponent_1;
    end
  end

  wire signed [15:0] twiddle_0_re;
  wire signed [15:0] twiddle_0_im;
  wire signed [15:0] twiddle_1_re;
  wire signed [15:0] twiddle_1_im;

  pfd_fft_twiddle u_twiddle_0 (
      .clk     (clk),
      .enable  (in_valid),
      .exponent(exponent_0),
      .w_re    (twiddle_0_re),
      .w_im    (twiddle_0_im)
  );

  pfd_fft_twiddle u_twiddle_1 (
      .clk     (clk),
      .enable  (in_valid),
      .exponent(exponent_1),
      .w_re    (twiddle_1_re),
      .w_im    (twiddle_1_im)
  );

  // data waits one cycle for the table, then one multiplier per lane takes three
  reg               valid_t;
  reg               valid_s0;
  reg               valid_s1;
  reg [        8:0] index_t;
  reg [        8:0] index_s0;
  reg [        8:0] index_s1;
  reg [4*WIDTH-1:0] data_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_t   <= 1'b0;
      valid_s0  <= 1'b0;
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
      index_t   <= 9'd0;
      index_s0  <= 9'd0;
      index_s1  <= 9'd0;
      out_index <= 9'd0;
    end else if (flush) begin
      valid_t   <= 1'b0;
      valid_s0  <= 1'b0;
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
      index_t   <= 9'd0;
      index_s0  <= 9'd0;
      index_s1  <= 9'd0;
      out_index <= 9'd0;
    end else begin
      valid_t   <= in_valid;
      valid_s0  <= valid_t;
      valid_s1  <= valid_s0;
      out_valid <= valid_s1;
      index_t   <= in_index;
      index_s0  <= index_t;
      index_s1  <= index_s0;
      out_index <= index_s1;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      data_t <= in_data;
    end
  end

  pfd_fft_cmul #(
      .WIDTH(WIDTH),
      .CONJ (CONJ)
  ) u_lane_0 (
      .clk     (clk),
      .in_valid(valid_t),
      .x_re    (data_t[0*WIDTH+:WIDTH]),
      .x_im    (data_t[1*WIDTH+:WIDTH]),
      .w_re    (twiddle_0_re),
      .w_im    (twiddle_0_im),
      .y_re    (out_data[0*WIDTH+:WIDTH]),
      .y_im    (out_data[1*WIDTH+:WIDTH])
  );

  pfd_fft_cmul #(
      .WIDTH(WIDTH),
      .CONJ (CONJ)
  ) u_lane_1 (
      .clk     (clk),
      .in_valid(valid_t),
      .x_re    (data_t[2*WIDTH+:WIDTH]),
      .x_im    (data_t[3*WIDTH+:WIDTH]),
      .w_re    (twiddle_1_re),
      .w_im    (twiddle_1_im),
      .y_re    (out_data[2*WIDTH+:WIDTH]),
      .y_im    (out_data[3*WIDTH+:WIDTH])
  );

endmodule
