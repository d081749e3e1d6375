module pfd_age_min #(
    parameter integer COUNT = 2,
    parameter integer AGE_W = 32
) (
    input  wire [      COUNT-1:0] valid,
    input  wire [COUNT*AGE_W-1:0] age,
    output wire                   any,
    output wire [      AGE_W-1:0] next_age
);

  // every pair is compared at once and the winner selected one-hot, so the depth is one comparator
  // and the increment runs beside it; ties go to the lower index
  reg [COUNT-1:0] win;
  reg [AGE_W-1:0] selected;
  reg [AGE_W-1:0] candidate;
  integer index;
  integer other;

  always @* begin
    selected = {AGE_W{1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      win[index] = valid[index];
      for (other = 0; other < COUNT; other = other + 1) begin
        if (other < index) begin
          win[index] = win[index] &&
              (!valid[other] || (age[index*AGE_W+:AGE_W] < age[other*AGE_W+:AGE_W]));
        end else if (other > index) begin
          win[index] = win[index] &&
              (!valid[other] || (age[index*AGE_W+:AGE_W] <= age[other*AGE_W+:AGE_W]));
        end
      end
      candidate = age[index*AGE_W+:AGE_W];
      if (!(&candidate)) begin
        candidate = candidate + 1'b1;
      end
      selected = selected | ({AGE_W{win[index]}} & candidate);
    end
  end

  assign any = |valid;
  assign next_age = selected;

endmodule
