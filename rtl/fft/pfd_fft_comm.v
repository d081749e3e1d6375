module pfd_fft_comm #(
    parameter integer WIDTH = 18,
    parameter integer SWAP  = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               in_valid,
    input  wire [        8:0] in_index,
    input  wire [4*WIDTH-1:0] in_data,
    output reg                out_valid,
    output reg  [        8:0] out_index,
    output reg  [4*WIDTH-1:0] out_data,
    output wire               perr
);

  localparam integer DELAY = 1 << SWAP;
  localparam integer LANE_W = 2 * WIDTH;
  localparam integer FLOP_BITS_MAX = 4096;
  localparam integer USE_RAM = (DELAY * LANE_W > FLOP_BITS_MAX) ? 1 : 0;
  localparam [SWAP:0] BLOCK_LAST = {(SWAP + 1) {1'b1}};
  localparam [SWAP:0] DRAIN_BEATS = DELAY[SWAP:0];

  wire [LANE_W-1:0] in_lane_0;
  wire [LANE_W-1:0] in_lane_1;
  wire              second_half;
  wire              block_end;
  wire              live;
  wire              draining;
  reg  [    SWAP:0] drain_left;
  reg  [       8:0] out_count;

  assign in_lane_0   = in_data[0+:LANE_W];
  assign in_lane_1   = in_data[LANE_W+:LANE_W];
  assign second_half = in_index[SWAP];
  assign block_end   = in_valid && (in_index[SWAP:0] == BLOCK_LAST);
  assign live        = in_valid && second_half;
  assign draining    = (drain_left != {(SWAP + 1) {1'b0}});

  // early queue: lane 0 of the first half, then lane 1 of the second half
  // late queue: lane 1 of the first half
  wire              early_push;
  wire [LANE_W-1:0] early_push_data;
  wire              early_pop;
  wire [LANE_W-1:0] early_head;
  wire              late_push;
  wire              late_pop;
  wire [LANE_W-1:0] late_head;
  wire              early_perr;
  wire              late_perr;

  assign early_push      = in_valid;
  assign early_push_data = second_half ? in_lane_1 : in_lane_0;
  assign early_pop       = live || draining;
  assign late_push       = in_valid && !second_half;
  assign late_pop        = draining;

  generate
    if (USE_RAM != 0) begin : g_ram
      pfd_fft_delay_ram #(
          .DEPTH(DELAY),
          .WIDTH(LANE_W)
      ) u_early (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .push     (early_push),
          .push_data(early_push_data),
          .pop      (early_pop),
          .head_data(early_head),
          .perr     (early_perr)
      );

      pfd_fft_delay_ram #(
          .DEPTH(DELAY),
          .WIDTH(LANE_W)
      ) u_late (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .push     (late_push),
          .push_data(in_lane_1),
          .pop      (late_pop),
          .head_data(late_head),
          .perr     (late_perr)
      );
    end else begin : g_flops
      pfd_fft_delay_flops #(
          .DEPTH(DELAY),
          .WIDTH(LANE_W)
      ) u_early (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .push     (early_push),
          .push_data(early_push_data),
          .pop      (early_pop),
          .head_data(early_head)
      );

      pfd_fft_delay_flops #(
          .DEPTH(DELAY),
          .WIDTH(LANE_W)
      ) u_late (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .push     (late_push),
          .push_data(in_lane_1),
          .pop      (late_pop),
          .head_data(late_head)
      );

      assign early_perr = 1'b0;
      assign late_perr  = 1'b0;
    end
  endgenerate

  assign perr = early_perr || late_perr;

  // the drain of a block always ends before the next block reaches its second half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left <= {(SWAP + 1) {1'b0}};
      out_count  <= 9'd0;
      out_valid  <= 1'b0;
      out_index  <= 9'd0;
    end else if (flush) begin
      drain_left <= {(SWAP + 1) {1'b0}};
      out_count  <= 9'd0;
      out_valid  <= 1'b0;
      out_index  <= 9'd0;
    end else begin
      if (block_end) begin
        drain_left <= DRAIN_BEATS;
      end else if (draining) begin
        drain_left <= drain_left - 1'b1;
      end
      if (live || draining) begin
        out_count <= out_count + 1'b1;
      end
      out_valid <= live || draining;
      out_index <= out_count;
    end
  end

  always @(posedge clk) begin
    if (draining) begin
      out_data <= {early_head, late_head};
    end else if (live) begin
      out_data <= {in_lane_0, early_head};
    end
  end

endmodule
