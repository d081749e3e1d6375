module pfd_watchdog #(
    parameter integer COUNT_W = 32
) (
    clk,
    rst_n,
    active,
    restart,
    limit,
    expire
);

  input wire clk;
  input wire rst_n;
  input wire active;
  input wire restart;
  input wire [COUNT_W-1:0] limit;
  output wire expire;

  reg [COUNT_W-1:0] count_q;
  reg [COUNT_W-1:0] limit_q;

  // a zero limit holds the counter, and a new limit restarts it
  wire off = (limit == {COUNT_W{1'b0}});
  wire restart_now = !active || restart || off || (limit != limit_q);
  wire [COUNT_W-1:0] count = restart_now ? {COUNT_W{1'b0}} :
      (&count_q) ? count_q : count_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      limit_q <= {COUNT_W{1'b0}};
    end else begin
      count_q <= count;
      limit_q <= limit;
    end
  end

  assign expire = active && !off && (count == limit);

endmodule
