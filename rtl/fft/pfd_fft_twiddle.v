module pfd_fft_twiddle (
    input  wire              clk,
    input  wire              enable,
    input  wire       [ 9:0] exponent,
    output reg signed [15:0] w_re,
    output reg signed [15:0] w_im
);

  // octant fold
  wire [ 1:0] quadrant;
  wire [ 7:0] offset;
  wire        mirror;
  wire [ 7:0] octant_index;
  wire [14:0] cosine;
  wire [14:0] sine;

  assign quadrant     = exponent[9:8];
  assign offset       = exponent[7:0];
  assign mirror       = offset[7] && (offset[6:0] != 7'd0);
  assign octant_index = mirror ? (8'd0 - offset) : offset;

  pfd_fft_twiddle_rom u_rom (
      .index (octant_index),
      .cosine(cosine),
      .sine  (sine)
  );

  // the table value is registered, the quadrant turn follows in the next cycle
  reg         [ 1:0] quadrant_q;
  reg         [14:0] near_q;
  reg         [14:0] far_q;
  wire signed [15:0] near;
  wire signed [15:0] far;

  always @(posedge clk) begin
    if (enable) begin
      quadrant_q <= quadrant;
      near_q     <= mirror ? sine : cosine;
      far_q      <= mirror ? cosine : sine;
    end
  end

  assign near = {1'b0, near_q};
  assign far  = {1'b0, far_q};

  // quadrant rotation by -j per quarter turn
  always @* begin
    case (quadrant_q)
      2'd0: begin
        w_re = near;
        w_im = -far;
      end
      2'd1: begin
        w_re = -far;
        w_im = -near;
      end
      2'd2: begin
        w_re = -near;
        w_im = far;
      end
      default: begin
        w_re = far;
        w_im = near;
      end
    endcase
  end

endmodule
