module pfd_fft_bf #(
    parameter integer IN_W     = 16,
    parameter integer OUT_W    = 18,
    parameter integer ROTATE   = 0,
    parameter integer ROT_BIT  = 0,
    parameter integer ROT_PLUS = 0
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               in_valid,
    input  wire [        8:0] in_index,
    input  wire [ 4*IN_W-1:0] in_data,
    output reg                out_valid,
    output reg  [        8:0] out_index,
    output reg  [4*OUT_W-1:0] out_data
);

  localparam integer GROWTH = OUT_W - IN_W;

  wire signed [OUT_W-1:0] a_re;
  wire signed [OUT_W-1:0] a_im;
  wire signed [OUT_W-1:0] b_re;
  wire signed [OUT_W-1:0] b_im;
  wire                    rotate;
  wire signed [OUT_W-1:0] sum_re;
  wire signed [OUT_W-1:0] sum_im;
  wire signed [OUT_W-1:0] difference_re;
  wire signed [OUT_W-1:0] difference_im;
  wire signed [OUT_W-1:0] negated;
  wire signed [OUT_W-1:0] lower_re;
  wire signed [OUT_W-1:0] lower_im;

  // sign extension to the output width
  assign a_re = {{GROWTH{in_data[1*IN_W-1]}}, in_data[0*IN_W+:IN_W]};
  assign a_im = {{GROWTH{in_data[2*IN_W-1]}}, in_data[1*IN_W+:IN_W]};
  assign b_re = {{GROWTH{in_data[3*IN_W-1]}}, in_data[2*IN_W+:IN_W]};
  assign b_im = {{GROWTH{in_data[4*IN_W-1]}}, in_data[3*IN_W+:IN_W]};

  generate
    if (ROTATE != 0) begin : g_rotate
      assign rotate = in_index[ROT_BIT];
    end else begin : g_plain
      assign rotate = 1'b0;
    end
  endgenerate

  assign sum_re        = a_re + b_re;
  assign sum_im        = a_im + b_im;
  assign difference_re = a_re - b_re;
  assign difference_im = a_im - b_im;

  // the trivial rotation of the difference selects after the adders, which keeps the index bit
  // and its fan-out off the carry chains: -j d = (d_im, b_re - a_re), +j d = (b_im - a_im, d_re)
  generate
    if (ROT_PLUS != 0) begin : g_plus_j
      assign negated  = b_im - a_im;
      assign lower_re = rotate ? negated : difference_re;
      assign lower_im = rotate ? difference_re : difference_im;
    end else begin : g_minus_j
      assign negated  = b_re - a_re;
      assign lower_re = rotate ? difference_im : difference_re;
      assign lower_im = rotate ? negated : difference_im;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_index <= 9'd0;
    end else if (flush) begin
      out_valid <= 1'b0;
      out_index <= 9'd0;
    end else begin
      out_valid <= in_valid;
      out_index <= in_index;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      out_data <= {lower_im, lower_re, sum_im, sum_re};
    end
  end

endmodule
