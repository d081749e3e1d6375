module pfd_fft_inv (
    clk,
    rst_n,
    flush,
    in_valid,
    in_data,
    in_sh,
    out_valid,
    out_index,
    out_last,
    out_data,
    out_sat,
    perr
);

  `include "pfd_defs.vh"

  localparam integer BEAT_W = PFD_LOG2N - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [PFD_YPAIR_W-1:0] in_data;
  input wire [PFD_SHIFT_W-1:0] in_sh;
  output wire out_valid;
  output wire [BEAT_W-1:0] out_index;
  output wire out_last;
  output wire [PFD_PAIR_W-1:0] out_data;
  output wire [1:0] out_sat;
  output wire perr;

  localparam integer IN_W = PFD_INV_IN_W;
  localparam integer OUT_W = PFD_Z_W;
  localparam integer ACC_W = PFD_INV_ACC_W;
  localparam integer STAGES = PFD_LOG2N;
  localparam integer SCALED_W = ACC_W + 1;

  // input register and beat count
  reg              head_valid;
  reg [BEAT_W-1:0] head_index;
  reg [4*IN_W-1:0] head_data;
  reg [BEAT_W-1:0] in_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_index <= {BEAT_W{1'b0}};
      in_count   <= {BEAT_W{1'b0}};
    end else if (flush) begin
      head_valid <= 1'b0;
      head_index <= {BEAT_W{1'b0}};
      in_count   <= {BEAT_W{1'b0}};
    end else begin
      head_valid <= in_valid;
      head_index <= in_count;
      if (in_valid) begin
        in_count <= in_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      head_data <= in_data;
    end
  end

  // conjugate twiddles, then butterflies on array bits 0 up to 9
  wire [STAGES-1:0] section_perr;

  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_sec
      localparam integer BIT = s;
      localparam integer SEC_IN_W = (s == 0) ? IN_W : IN_W + s + 1;
      localparam integer SEC_OUT_W = IN_W + s + 2;
      localparam integer SECOND_OF_STAGE = (BIT % 2 == 0) ? 1 : 0;
      localparam integer HAS_TWIDDLE = (SECOND_OF_STAGE != 0 && BIT >= 2) ? 1 : 0;

      wire                   sec_in_valid;
      wire [     BEAT_W-1:0] sec_in_index;
      wire [ 4*SEC_IN_W-1:0] sec_in_data;
      wire                   rot_valid;
      wire [     BEAT_W-1:0] rot_index;
      wire [ 4*SEC_IN_W-1:0] rot_data;
      wire                   bf_valid;
      wire [     BEAT_W-1:0] bf_index;
      wire [4*SEC_OUT_W-1:0] bf_data;
      wire                   sec_out_valid;
      wire [     BEAT_W-1:0] sec_out_index;
      wire [4*SEC_OUT_W-1:0] sec_out_data;

      if (s == 0) begin : g_head
        assign sec_in_valid = head_valid;
        assign sec_in_index = head_index;
        assign sec_in_data  = head_data;
      end else begin : g_link
        assign sec_in_valid = g_sec[s-1].sec_out_valid;
        assign sec_in_index = g_sec[s-1].sec_out_index;
        assign sec_in_data  = g_sec[s-1].sec_out_data;
      end

      if (HAS_TWIDDLE != 0) begin : g_twiddle
        pfd_fft_rotator #(
            .WIDTH(SEC_IN_W),
            .SPLIT(BIT),
            .CONJ (1)
        ) u_rotator (
            .clk      (clk),
            .rst_n    (rst_n),
            .flush    (flush),
            .in_valid (sec_in_valid),
            .in_index (sec_in_index),
            .in_data  (sec_in_data),
            .out_valid(rot_valid),
            .out_index(rot_index),
            .out_data (rot_data)
        );
      end else begin : g_no_twiddle
        assign rot_valid = sec_in_valid;
        assign rot_index = sec_in_index;
        assign rot_data  = sec_in_data;
      end

      // the second butterfly of a stage carries the +j of its last quarter
      pfd_fft_bf #(
          .IN_W    (SEC_IN_W),
          .OUT_W   (SEC_OUT_W),
          .ROTATE  (SECOND_OF_STAGE),
          .ROT_BIT (BIT),
          .ROT_PLUS(1)
      ) u_bf (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (rot_valid),
          .in_index (rot_index),
          .in_data  (rot_data),
          .out_valid(bf_valid),
          .out_index(bf_index),
          .out_data (bf_data)
      );

      if (BIT < STAGES - 1) begin : g_comm
        pfd_fft_comm #(
            .WIDTH(SEC_OUT_W),
            .SWAP (BIT)
        ) u_comm (
            .clk      (clk),
            .rst_n    (rst_n),
            .flush    (flush),
            .in_valid (bf_valid),
            .in_index (bf_index),
            .in_data  (bf_data),
            .out_valid(sec_out_valid),
            .out_index(sec_out_index),
            .out_data (sec_out_data),
            .perr     (section_perr[s])
        );
      end else begin : g_no_comm
        assign sec_out_valid   = bf_valid;
        assign sec_out_index   = bf_index;
        assign sec_out_data    = bf_data;
        assign section_perr[s] = 1'b0;
      end
    end
  endgenerate

  assign perr = |section_perr;

  // output shift, taken with beat 0 and held for the transform
  wire                   last_valid;
  wire [     BEAT_W-1:0] last_index;
  wire [    4*ACC_W-1:0] last_data;
  reg  [PFD_SHIFT_W-1:0] sh_held;
  wire [PFD_SHIFT_W-1:0] sh_now;
  reg                    scaled_valid;
  reg  [     BEAT_W-1:0] scaled_index;
  reg  [ 4*SCALED_W-1:0] scaled_data;
  wire [ 4*SCALED_W-1:0] scaled;

  assign last_valid = g_sec[STAGES-1].sec_out_valid;
  assign last_index = g_sec[STAGES-1].sec_out_index;
  assign last_data  = g_sec[STAGES-1].sec_out_data;
  assign sh_now     = (last_index == {BEAT_W{1'b0}}) ? in_sh : sh_held;

  // shift by sh - 1 here and round off the last bit after, so sh = 0 doubles first
  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_scale
      wire signed [SCALED_W-1:0] value;

      assign value = {last_data[(part+1)*ACC_W-1], last_data[part*ACC_W+:ACC_W]};
      assign scaled[part*SCALED_W+:SCALED_W] = (sh_now == {PFD_SHIFT_W{1'b0}}) ? (value <<< 1) :
          (value >>> (sh_now - 1'b1));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_held      <= {PFD_SHIFT_W{1'b0}};
      scaled_valid <= 1'b0;
      scaled_index <= {BEAT_W{1'b0}};
    end else if (flush) begin
      sh_held      <= {PFD_SHIFT_W{1'b0}};
      scaled_valid <= 1'b0;
      scaled_index <= {BEAT_W{1'b0}};
    end else begin
      if (last_valid && (last_index == {BEAT_W{1'b0}})) begin
        sh_held <= in_sh;
      end
      scaled_valid <= last_valid;
      scaled_index <= last_index;
    end
  end

  always @(posedge clk) begin
    if (last_valid) begin
      scaled_data <= scaled;
    end
  end

  // rounding and saturation
  localparam integer QUOTIENT_W = SCALED_W;
  localparam integer HEAD_W = QUOTIENT_W - OUT_W + 1;

  reg                result_valid;
  reg  [ BEAT_W-1:0] result_index;
  reg  [4*OUT_W-1:0] result_data;
  reg  [        1:0] result_sat;
  wire [4*OUT_W-1:0] rounded;
  wire [        3:0] clipped;

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_round
      // the rounding bit falls away with the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SCALED_W:0] sum;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [QUOTIENT_W-1:0] quotient;
      wire fits;

      assign sum = {scaled_data[(part+1)*SCALED_W-1], scaled_data[part*SCALED_W+:SCALED_W]} +
          {{SCALED_W{1'b0}}, 1'b1};
      assign quotient = sum[SCALED_W:1];
      assign fits = (quotient[QUOTIENT_W-1:OUT_W-1] == {HEAD_W{1'b0}}) ||
          (quotient[QUOTIENT_W-1:OUT_W-1] == {HEAD_W{1'b1}});
      assign rounded[part*OUT_W+:OUT_W] = fits ? quotient[OUT_W-1:0] :
          {quotient[QUOTIENT_W-1], {(OUT_W - 1) {!quotient[QUOTIENT_W-1]}}};
      assign clipped[part] = !fits;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_index <= {BEAT_W{1'b0}};
      result_sat   <= 2'b00;
    end else if (flush) begin
      result_valid <= 1'b0;
      result_index <= {BEAT_W{1'b0}};
      result_sat   <= 2'b00;
    end else begin
      result_valid <= scaled_valid;
      result_index <= scaled_index;
      result_sat   <= scaled_valid ? {clipped[3] || clipped[2], clipped[1] || clipped[0]} : 2'b00;
    end
  end

  always @(posedge clk) begin
    if (scaled_valid) begin
      result_data <= rounded;
    end
  end

  assign out_valid = result_valid;
  assign out_index = result_index;
  assign out_last  = result_valid && (result_index == {BEAT_W{1'b1}});
  assign out_data  = result_data;
  assign out_sat   = result_sat;

endmodule
