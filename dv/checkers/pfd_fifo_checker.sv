module pfd_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH):0] count
);

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  localparam int ModelSize = 2 * DEPTH;

  logic [WIDTH-1:0] model[ModelSize];
  int unsigned model_head;
  int unsigned model_tail;
  int unsigned model_count;
  logic [WIDTH-1:0] model_front;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // reference queue, written with nonblocking updates so that properties see the state before the edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head <= 0;
      model_tail <= 0;
    end else begin
      if (push) begin
        model[model_tail%ModelSize] <= in_data;
        model_tail <= model_tail + 1;
      end
      if (pop) begin
        model_head <= model_head + 1;
      end
    end
  end

  assign model_count = model_tail - model_head;
  assign model_front = model[model_head%ModelSize];

  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !in_ready && !out_valid)
  else $error("%m: ready or valid asserted in reset");

  known_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("%m: unknown handshake");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> int'(count) < DEPTH)
  else $error("%m: push into a full fifo");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != 0)
  else $error("%m: pop from an empty fifo");

  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model_count)
  else $error("%m: count %0d, %0d entries held", $sampled(count), $sampled(model_count));

  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_data == model_front)
  else $error("%m: popped %h, expected %h", $sampled(out_data), $sampled(model_front));

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("%m: output changed while stalled");

  valid_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0))
  else $error("%m: out_valid does not follow count");

  ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> int'(count) != DEPTH)
  else $error("%m: in_ready while full");

endmodule

bind pfd_fifo pfd_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
