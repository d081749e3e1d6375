module pfd_fft_comm_checker #(
    parameter int WIDTH = 18,
    parameter int SWAP  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic live,
    input logic draining,
    input logic early_push,
    input logic early_pop,
    input logic late_push,
    input logic late_pop
);

  localparam int Delay = 1 << SWAP;

  int early_count;
  int late_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_count <= 0;
      late_count  <= 0;
    end else if (flush) begin
      early_count <= 0;
      late_count  <= 0;
    end else begin
      early_count <= early_count + int'(early_push) - int'(early_pop);
      late_count  <= late_count + int'(late_push) - int'(late_pop);
    end
  end

  // the drain of a block ends before the next block reaches its second half
  drain_before_live :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(live && draining))
  else $error("%m: live beat while draining");

  known_control :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !$isunknown({in_valid, draining}))
  else $error("%m: unknown valid or drain state");

  early_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || flush) early_pop |-> early_count > 0)
  else $error("%m: early queue popped while empty");

  late_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || flush) late_pop |-> late_count > 0)
  else $error("%m: late queue popped while empty");

  early_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || flush) early_count <= Delay)
  else $error("%m: early queue holds %0d of %0d", early_count, Delay);

  late_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || flush) late_count <= Delay)
  else $error("%m: late queue holds %0d of %0d", late_count, Delay);

endmodule

bind pfd_fft_comm pfd_fft_comm_checker #(
    .WIDTH(WIDTH),
    .SWAP (SWAP)
) u_comm_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .live      (live),
    .draining  (draining),
    .early_push(early_push),
    .early_pop (early_pop),
    .late_push (late_push),
    .late_pop  (late_pop)
);
