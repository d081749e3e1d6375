module pfd_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_BITS_MAX = 4096;
  localparam [ADDR_W:0] FULL_COUNT = DEPTH[ADDR_W:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W-1:0] write_ptr_q;
  reg [ADDR_W-1:0] read_ptr_q;
  reg [ADDR_W:0] count_q;
  reg in_ready_q;
  reg out_valid_q;

  wire push = in_valid && in_ready_q;
  wire pop = out_valid_q && out_ready;
  wire [ADDR_W:0] count_next = count_q + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};

  generate
    if (DEPTH < 2 || (1 << ADDR_W) != DEPTH) begin : g_error_depth
      pfd_fifo_needs_power_of_two_depth u_error ();
    end
    if (DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_error_size
      pfd_fifo_over_4096_bits u_error ();
    end
  endgenerate

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {ADDR_W{1'b0}};
      read_ptr_q  <= {ADDR_W{1'b0}};
      count_q     <= {(ADDR_W + 1) {1'b0}};
      in_ready_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q     <= count_next;
      in_ready_q  <= count_next != FULL_COUNT;
      out_valid_q <= count_next != {(ADDR_W + 1) {1'b0}};
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = mem[read_ptr_q];
  assign count     = count_q;

endmodule
