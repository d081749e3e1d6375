module pfd_parity #(
    parameter integer WIDTH = 8
) (
    input  wire [            WIDTH-1:0] data,
    output reg  [(WIDTH + 7) / 8 - 1:0] parity
);

  localparam integer PARITY_W = (WIDTH + 7) / 8;

  integer group;
  integer position;

  // one even parity bit per byte, the last byte may be partial
  always @* begin
    parity = {PARITY_W{1'b0}};
    for (group = 0; group < PARITY_W; group = group + 1) begin
      for (position = 0; position < 8; position = position + 1) begin
        if (group * 8 + position < WIDTH) begin
          parity[group] = parity[group] ^ data[group*8+position];
        end
      end
    end
  end

endmodule
