module pfd_fft_fwd (
    clk,
    rst_n,
    flush,
    in_valid,
    in_shift,
    in_soft,
    in_data,
    out_valid,
    out_index,
    out_last,
    out_data,
    perr
);

  `include "pfd_defs.vh"

  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer IN_SHIFT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  input wire [IN_SHIFT_W-1:0] in_shift;
  input wire in_soft;
  input wire [PFD_PAIR_W-1:0] in_data;
  output wire out_valid;
  output wire [BEAT_W-1:0] out_index;
  output wire out_last;
  output wire [PFD_PAIR_W-1:0] out_data;
  output wire perr;

  localparam integer IN_W = PFD_FWD_IN_W;
  localparam integer OUT_W = PFD_R_W;
  localparam integer ACC_W = PFD_FWD_ACC_W;
  localparam integer STAGES = PFD_LOG2N;
  localparam integer ROUND_SHIFT = PFD_FWD_OUT_SHIFT;
  localparam integer SOFT_SHIFT = PFD_FWD_SOFT_SHIFT;

  // input beat count and shift
  reg  [       8:0] in_count;
  wire [4*IN_W-1:0] shifted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= 9'd0;
    end else if (flush) begin
      in_count <= 9'd0;
    end else if (in_valid) begin
      in_count <= in_count + 1'b1;
    end
  end

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_shift
      assign shifted[part*IN_W+:IN_W] = in_data[part*IN_W+:IN_W] << in_shift;
    end
  endgenerate

  // butterflies on array bits 9 down to 0, the lane carrying the bit in turn
  wire [STAGES-1:0] section_perr;

  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_sec
      localparam integer BIT = STAGES - 1 - s;
      localparam integer SEC_IN_W = (s == 0) ? IN_W : IN_W + s + 1;
      localparam integer SEC_OUT_W = IN_W + s + 2;
      localparam integer FIRST_OF_STAGE = BIT % 2;
      localparam integer HAS_TWIDDLE = (FIRST_OF_STAGE == 0 && BIT >= 2) ? 1 : 0;

      wire                   sec_in_valid;
      wire [            8:0] sec_in_index;
      wire [ 4*SEC_IN_W-1:0] sec_in_data;
      wire                   bf_valid;
      wire [            8:0] bf_index;
      wire [4*SEC_OUT_W-1:0] bf_data;
      wire                   rot_valid;
      wire [            8:0] rot_index;
      wire [4*SEC_OUT_W-1:0] rot_data;
      wire                   sec_out_valid;
      wire [            8:0] sec_out_index;
      wire [4*SEC_OUT_W-1:0] sec_out_data;

      if (s == 0) begin : g_head
        assign sec_in_valid = in_valid;
        assign sec_in_index = in_count;
        assign sec_in_data  = shifted;
      end else begin : g_link
        assign sec_in_valid = g_sec[s-1].sec_out_valid;
        assign sec_in_index = g_sec[s-1].sec_out_index;
        assign sec_in_data  = g_sec[s-1].sec_out_data;
      end

      // the first butterfly of a stage carries the -j of its last quarter
      pfd_fft_bf #(
          .IN_W    (SEC_IN_W),
          .OUT_W   (SEC_OUT_W),
          .ROTATE  (FIRST_OF_STAGE),
          .ROT_BIT ((BIT > 0) ? BIT - 1 : 0),
          .ROT_PLUS(0)
      ) u_bf (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (sec_in_valid),
          .in_index (sec_in_index),
          .in_data  (sec_in_data),
          .out_valid(bf_valid),
          .out_index(bf_index),
          .out_data (bf_data)
      );

      if (HAS_TWIDDLE != 0) begin : g_twiddle
        pfd_fft_rotator #(
            .WIDTH(SEC_OUT_W),
            .SPLIT(BIT),
            .CONJ (0)
        ) u_rotator (
            .clk      (clk),
            .rst_n    (rst_n),
            .flush    (flush),
            .in_valid (bf_valid),
            .in_index (bf_index),
            .in_data  (bf_data),
            .out_valid(rot_valid),
            .out_index(rot_index),
            .out_data (rot_data)
        );
      end else begin : g_no_twiddle
        assign rot_valid = bf_valid;
        assign rot_index = bf_index;
        assign rot_data  = bf_data;
      end

      if (BIT >= 1) begin : g_comm
        pfd_fft_comm #(
            .WIDTH(SEC_OUT_W),
            .SWAP (BIT - 1)
        ) u_comm (
            .clk      (clk),
            .rst_n    (rst_n),
            .flush    (flush),
            .in_valid (rot_valid),
            .in_index (rot_index),
            .in_data  (rot_data),
            .out_valid(sec_out_valid),
            .out_index(sec_out_index),
            .out_data (sec_out_data),
            .perr     (section_perr[s])
        );
      end else begin : g_no_comm
        assign sec_out_valid   = rot_valid;
        assign sec_out_index   = rot_index;
        assign sec_out_data    = rot_data;
        assign section_perr[s] = 1'b0;
      end
    end
  endgenerate

  assign perr = |section_perr;

  // output rounding and saturation
  wire               last_valid;
  wire [        8:0] last_index;
  wire [4*ACC_W-1:0] last_data;
  reg                result_valid;
  reg  [        8:0] result_index;
  reg  [4*OUT_W-1:0] result_data;
  wire [4*OUT_W-1:0] rounded;

  assign last_valid = g_sec[STAGES-1].sec_out_valid;
  assign last_index = g_sec[STAGES-1].sec_out_index;
  assign last_data  = g_sec[STAGES-1].sec_out_data;

  // soft-symbol transforms round by two more bits, so each transform's source is queued from
  // its first input beat to its last output beat (at most two transforms are in flight)
  localparam integer FLAGS = 4;
  reg [FLAGS-1:0] soft_queue;
  reg [2:0] soft_count;
  wire soft_push = in_valid && (in_count == 9'd0);
  wire soft_pop = last_valid && (last_index == 9'd511);
  wire soft_head = soft_queue[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_queue <= {FLAGS{1'b0}};
      soft_count <= 3'd0;
    end else if (flush) begin
      soft_queue <= {FLAGS{1'b0}};
      soft_count <= 3'd0;
    end else begin
      case ({
        soft_push, soft_pop
      })
        2'b10: begin
          soft_queue[soft_count[1:0]] <= in_soft;
          soft_count <= soft_count + 1'b1;
        end
        2'b01: begin
          soft_queue <= {1'b0, soft_queue[FLAGS-1:1]};
          soft_count <= soft_count - 1'b1;
        end
        2'b11: begin
          soft_queue <= {1'b0, soft_queue[FLAGS-1:1]};
          soft_queue[soft_count[1:0]-1'b1] <= in_soft;
        end
        default: ;
      endcase
    end
  end

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_round
      wire [ACC_W-1:0] value = last_data[part*ACC_W+:ACC_W];
      wire [OUT_W-1:0] rounded_hw;
      wire [OUT_W-1:0] rounded_soft;

      pfd_fft_round #(
          .IN_W (ACC_W),
          .OUT_W(OUT_W),
          .SHIFT(ROUND_SHIFT)
      ) u_round_hw (
          .value  (value),
          .rounded(rounded_hw)
      );

      pfd_fft_round #(
          .IN_W (ACC_W),
          .OUT_W(OUT_W),
          .SHIFT(SOFT_SHIFT)
      ) u_round_soft (
          .value  (value),
          .rounded(rounded_soft)
      );

      assign rounded[part*OUT_W+:OUT_W] = soft_head ? rounded_soft : rounded_hw;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_index <= 9'd0;
    end else if (flush) begin
      result_valid <= 1'b0;
      result_index <= 9'd0;
    end else begin
      result_valid <= last_valid;
      result_index <= last_index;
    end
  end

  always @(posedge clk) begin
    if (last_valid) begin
      result_data <= rounded;
    end
  end

  assign out_valid = result_valid;
  assign out_index = result_index;
  assign out_last  = result_valid && (result_index == 9'd511);
  assign out_data  = result_data;

endmodule
