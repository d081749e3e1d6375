module pfd_skid_age #(
    parameter integer AGE_W = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire             pop,
    output wire [AGE_W-1:0] head_age
);

  localparam [AGE_W-1:0] ONE = {{(AGE_W - 1) {1'b0}}, 1'b1};

  function [AGE_W-1:0] older;
    input [AGE_W-1:0] age;
    begin
      older = (&age) ? age : age + 1'b1;
    end
  endfunction

  // beats in the skid buffer, oldest first, with their ages at the next clock edge
  reg  [      1:0] held_q;
  reg  [AGE_W-1:0] first_age_q;
  reg  [AGE_W-1:0] second_age_q;

  wire [      1:0] kept = held_q - {1'b0, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 2'd0;
      first_age_q  <= {AGE_W{1'b0}};
      second_age_q <= {AGE_W{1'b0}};
    end else begin
      held_q       <= kept + {1'b0, push};
      first_age_q  <= (kept == 2'd0) ? ONE : older(pop ? second_age_q : first_age_q);
      second_age_q <= (kept == 2'd1) ? ONE : older(second_age_q);
    end
  end

  assign head_age = first_age_q;

endmodule
