module pfd_slv_gram (
    clk,
    rst_n,
    flush,
    start,
    h,
    variance,
    n0,
    a_diag,
    a_phase1,
    a_phase2,
    a_phase3,
    r
);

  `include "pfd_defs.vh"

  localparam integer EST_W = PFD_EST_W;
  localparam integer VAR_W = PFD_VAR_W;
  localparam integer N0_W = PFD_N0_W;
  localparam integer NORM_W = PFD_NORM_W;
  localparam integer SLOTS = 4;
  localparam integer P_W = 2 * EST_W + 1;
  localparam integer V_W = P_W + VAR_W - 1;
  localparam integer HALF_W = V_W + 2;
  localparam integer G_W = HALF_W + 1;
  localparam integer LEN_W = 6;
  localparam integer A_W = PFD_GAM_W;
  localparam integer A_BUS_W = SLOTS * A_W;
  localparam integer VAR_FRAC = 15;
  localparam [LEN_W-1:0] NORM_BASE = PFD_GAM_NORM[LEN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire start;
  input wire [PFD_H_BUS_W-1:0] h;
  input wire [PFD_VAR_BUS_W-1:0] variance;
  input wire [N0_W-1:0] n0;
  output reg [A_BUS_W-1:0] a_diag;
  output reg [A_BUS_W-1:0] a_phase1;
  output reg [A_BUS_W-1:0] a_phase2;
  output reg [A_BUS_W-1:0] a_phase3;
  output reg [NORM_W-1:0] r;

  // entry of each slot per phase: diagonal, then G10 G20, G30 G21, G31 G32
  function [1:0] slot_row;
    input [1:0] slot_index;
    input [1:0] phase;
    begin
      case ({
        slot_index, phase
      })
        4'b00_00: slot_row = 2'd0;
        4'b00_01: slot_row = 2'd1;
        4'b00_10: slot_row = 2'd3;
        4'b00_11: slot_row = 2'd3;
        4'b01_00: slot_row = 2'd1;
        4'b01_01: slot_row = 2'd1;
        4'b01_10: slot_row = 2'd3;
        4'b01_11: slot_row = 2'd3;
        4'b10_00: slot_row = 2'd2;
        4'b10_01: slot_row = 2'd2;
        4'b10_10: slot_row = 2'd2;
        4'b10_11: slot_row = 2'd3;
        4'b11_00: slot_row = 2'd3;
        4'b11_01: slot_row = 2'd2;
        4'b11_10: slot_row = 2'd2;
        default:  slot_row = 2'd3;
      endcase
    end
  endfunction

  function [1:0] slot_col;
    input [1:0] slot_index;
    input [1:0] phase;
    begin
      case ({
        slot_index, phase
      })
        4'b00_00: slot_col = 2'd0;
        4'b00_01: slot_col = 2'd0;
        4'b00_10: slot_col = 2'd0;
        4'b00_11: slot_col = 2'd1;
        4'b01_00: slot_col = 2'd1;
        4'b01_01: slot_col = 2'd0;
        4'b01_10: slot_col = 2'd0;
        4'b01_11: slot_col = 2'd1;
        4'b10_00: slot_col = 2'd2;
        4'b10_01: slot_col = 2'd0;
        4'b10_10: slot_col = 2'd1;
        4'b10_11: slot_col = 2'd2;
        4'b11_00: slot_col = 2'd3;
        4'b11_01: slot_col = 2'd0;
        4'b11_10: slot_col = 2'd1;
        default:  slot_col = 2'd2;
      endcase
    end
  endfunction

  function [2*EST_W-1:0] antenna;
    input [PFD_NA*2*EST_W-1:0] user_h;
    input [1:0] index;
    begin
      case (index)
        2'd0: antenna = user_h[0+:2*EST_W];
        2'd1: antenna = user_h[2*EST_W+:2*EST_W];
        2'd2: antenna = user_h[4*EST_W+:2*EST_W];
        default: antenna = user_h[6*EST_W+:2*EST_W];
      endcase
    end
  endfunction

  function [LEN_W-1:0] bit_length;
    input [G_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < G_W - 1; bit_index = bit_index + 1) begin
        if (value[bit_index]) bit_length = bit_index[LEN_W-1:0] + 1'b1;
      end
    end
  endfunction

  // phase of the four-cycle slot
  reg run_d1;
  reg run_d2;
  reg run_d3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_d1 <= 1'b0;
      run_d2 <= 1'b0;
      run_d3 <= 1'b0;
    end else if (flush) begin
      run_d1 <= 1'b0;
      run_d2 <= 1'b0;
      run_d3 <= 1'b0;
    end else begin
      run_d1 <= start;
      run_d2 <= run_d1;
      run_d3 <= run_d2;
    end
  end

  wire active_s0 = start | run_d1 | run_d2 | run_d3;

  // the phase count rests at zero, where each start finds it
  reg [1:0] phase_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_s0 <= 2'd0;
    else if (flush) phase_s0 <= 2'd0;
    else if (start || phase_s0 != 2'd0) phase_s0 <= phase_s0 + 2'd1;
  end

  reg [5:1] valid_q;
  reg [1:0] phase_s1;
  reg [1:0] phase_s2;
  reg [1:0] phase_s3;
  reg [1:0] phase_s4;
  reg [1:0] phase_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 5'd0;
      phase_s1 <= 2'd0;
      phase_s2 <= 2'd0;
      phase_s3 <= 2'd0;
      phase_s4 <= 2'd0;
      phase_s5 <= 2'd0;
    end else if (flush) begin
      valid_q  <= 5'd0;
      phase_s1 <= 2'd0;
      phase_s2 <= 2'd0;
      phase_s3 <= 2'd0;
      phase_s4 <= 2'd0;
      phase_s5 <= 2'd0;
    end else begin
      valid_q  <= {valid_q[4:1], active_s0};
      phase_s1 <= phase_s0;
      phase_s2 <= phase_s1;
      phase_s3 <= phase_s2;
      phase_s4 <= phase_s3;
      phase_s5 <= phase_s4;
    end
  end

  // products per user and slot
  reg [PFD_VAR_BUS_W-1:0] var_s1;
  reg [N0_W-1:0] n0_s1;
  reg [N0_W-1:0] n0_s2;
  reg [N0_W-1:0] n0_s3;

  always @(posedge clk) begin
    var_s1 <= variance;
    n0_s1  <= n0;
    n0_s2  <= n0_s1;
    n0_s3  <= n0_s2;
  end

  reg [SLOTS*HALF_W-1:0] low_s3;
  reg [SLOTS*HALF_W-1:0] high_s3;
  reg [SLOTS*G_W-1:0] g_s4;

  genvar slot;
  genvar user;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [1:0] SLOT_INDEX = slot;
      wire [1:0] row = slot_row(SLOT_INDEX, phase_s0);
      wire [1:0] col = slot_col(SLOT_INDEX, phase_s0);
      wire imag_form = SLOT_INDEX[0] && (phase_s0 != 2'd0);
      wire [PFD_NU*V_W-1:0] scaled;

      for (user = 0; user < PFD_NU; user = user + 1) begin : g_user
        wire [PFD_NA*2*EST_W-1:0] h_user = h[PFD_NA*2*EST_W*user+:PFD_NA*2*EST_W];
        wire [2*EST_W-1:0] h_row = antenna(h_user, row);
        wire [2*EST_W-1:0] h_col = antenna(h_user, col);
        wire signed [EST_W-1:0] row_re = h_row[EST_W-1:0];
        wire signed [EST_W-1:0] row_im = h_row[2*EST_W-1:EST_W];
        wire signed [EST_W-1:0] col_re = h_col[EST_W-1:0];
        wire signed [EST_W-1:0] col_im = h_col[2*EST_W-1:EST_W];

        // conj(H[row]) H[col], with real part re*re + im*im and imaginary part re*im - im*re
        wire signed [EST_W:0] col_re_wide = {col_re[EST_W-1], col_re};
        wire signed [EST_W:0] col_im_wide = {col_im[EST_W-1], col_im};
        wire signed [EST_W:0] first_factor = imag_form ? col_im_wide : col_re_wide;
        wire signed [EST_W:0] second_factor = imag_form ? -col_re_wide : col_im_wide;

        reg signed [P_W-1:0] product_s1;
        reg signed [V_W-1:0] scaled_s2;

        always @(posedge clk) begin
          product_s1 <= row_re * first_factor + row_im * second_factor;
        end

        wire signed [VAR_W:0] weight = {1'b0, var_s1[VAR_W*user+:VAR_W]};

        always @(posedge clk) begin
          scaled_s2 <= weight * product_s1;
        end

        assign scaled[V_W*user+:V_W] = scaled_s2;
      end

      // sum over users in two halves, then the noise term on the diagonal
      wire signed [HALF_W-1:0] v0 = {{(HALF_W - V_W) {scaled[V_W*0+V_W-1]}}, scaled[V_W*0+:V_W]};
      wire signed [HALF_W-1:0] v1 = {{(HALF_W - V_W) {scaled[V_W*1+V_W-1]}}, scaled[V_W*1+:V_W]};
      wire signed [HALF_W-1:0] v2 = {{(HALF_W - V_W) {scaled[V_W*2+V_W-1]}}, scaled[V_W*2+:V_W]};
      wire signed [HALF_W-1:0] v3 = {{(HALF_W - V_W) {scaled[V_W*3+V_W-1]}}, scaled[V_W*3+:V_W]};
      wire signed [HALF_W-1:0] v4 = {{(HALF_W - V_W) {scaled[V_W*4+V_W-1]}}, scaled[V_W*4+:V_W]};
      wire signed [HALF_W-1:0] v5 = {{(HALF_W - V_W) {scaled[V_W*5+V_W-1]}}, scaled[V_W*5+:V_W]};
      wire signed [HALF_W-1:0] v6 = {{(HALF_W - V_W) {scaled[V_W*6+V_W-1]}}, scaled[V_W*6+:V_W]};
      wire signed [HALF_W-1:0] v7 = {{(HALF_W - V_W) {scaled[V_W*7+V_W-1]}}, scaled[V_W*7+:V_W]};

      always @(posedge clk) begin
        low_s3[HALF_W*slot+:HALF_W]  <= v0 + v1 + v2 + v3;
        high_s3[HALF_W*slot+:HALF_W] <= v4 + v5 + v6 + v7;
      end

      wire signed [HALF_W-1:0] low = low_s3[HALF_W*slot+:HALF_W];
      wire signed [HALF_W-1:0] high = high_s3[HALF_W*slot+:HALF_W];
      wire signed [G_W-1:0] noise = (phase_s3 == 2'd0) ?
          {{(G_W - N0_W - VAR_FRAC) {1'b0}}, n0_s3, {VAR_FRAC{1'b0}}} : {G_W{1'b0}};

      always @(posedge clk) begin
        g_s4[G_W*slot+:G_W] <= {low[HALF_W-1], low} + {high[HALF_W-1], high} + noise;
      end
    end
  endgenerate

  // normalization from the diagonal, which comes first
  wire [LEN_W-1:0] length0 = bit_length(g_s4[G_W*0+:G_W]);
  wire [LEN_W-1:0] length1 = bit_length(g_s4[G_W*1+:G_W]);
  wire [LEN_W-1:0] length2 = bit_length(g_s4[G_W*2+:G_W]);
  wire [LEN_W-1:0] length3 = bit_length(g_s4[G_W*3+:G_W]);
  wire [LEN_W-1:0] length01 = (length0 > length1) ? length0 : length1;
  wire [LEN_W-1:0] length23 = (length2 > length3) ? length2 : length3;
  wire [LEN_W-1:0] length_max = (length01 > length23) ? length01 : length23;
  wire [LEN_W-1:0] norm = (length_max > NORM_BASE) ? length_max - NORM_BASE : {LEN_W{1'b0}};

  reg [SLOTS*G_W-1:0] g_s5;

  always @(posedge clk) begin
    if (valid_q[4] && phase_s4 == 2'd0) r <= norm[NORM_W-1:0];
    g_s5 <= g_s4;
  end

  // A = sat(rshr(G, r), 18)
  wire [A_BUS_W-1:0] a_next;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_norm
      pfd_slv_round #(
          .IN_W   (G_W),
          .SHIFT_W(NORM_W),
          .OUT_W  (A_W)
      ) u_round (
          .din  (g_s5[G_W*slot+:G_W]),
          .shift(r),
          .dout (a_next[A_W*slot+:A_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_q[5]) begin
      case (phase_s5)
        2'd0: a_diag <= a_next;
        2'd1: a_phase1 <= a_next;
        2'd2: a_phase2 <= a_next;
        default: a_phase3 <= a_next;
      endcase
    end
  end

endmodule
