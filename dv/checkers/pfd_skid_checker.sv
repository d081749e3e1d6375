module pfd_skid_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  localparam int Capacity = 2;
  localparam int ModelSize = 4;

  logic [WIDTH-1:0] model[ModelSize];
  int unsigned model_head;
  int unsigned model_tail;
  int unsigned model_count;
  logic [WIDTH-1:0] model_front;
  logic out_of_reset_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // reference queue, written with nonblocking updates so that properties see the state before the edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head <= 0;
      model_tail <= 0;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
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

  within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= Capacity)
  else $error("%m: %0d entries held", $sampled(model_count));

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
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count != 0))
  else $error("%m: out_valid with %0d entries held", $sampled(model_count));

  ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> in_ready == (model_count < Capacity))
  else $error("%m: in_ready with %0d entries held", $sampled(model_count));

endmodule

bind pfd_skid pfd_skid_checker #(
    .WIDTH(WIDTH)
) u_skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
