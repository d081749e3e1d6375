module pfd_fft_delay_flops #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    // a one-entry line has no pointers, so it needs no reset, flush or pop
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             rst_n,
    input  wire             flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             pop,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [WIDTH-1:0] head_data
);

  generate
    if (DEPTH == 1) begin : g_register
      reg [WIDTH-1:0] entry;

      // a pop and a push in one cycle read the old entry
      always @(posedge clk) begin
        if (push) begin
          entry <= push_data;
        end
      end

      assign head_data = entry;

    end else begin : g_ring
      localparam integer PTR_W = $clog2(DEPTH);
      localparam integer LAST_ENTRY = DEPTH - 1;
      localparam [PTR_W-1:0] LAST = LAST_ENTRY[PTR_W-1:0];

      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [PTR_W-1:0] write_ptr;
      reg [PTR_W-1:0] read_ptr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_ptr <= {PTR_W{1'b0}};
          read_ptr  <= {PTR_W{1'b0}};
        end else if (flush) begin
          write_ptr <= {PTR_W{1'b0}};
          read_ptr  <= {PTR_W{1'b0}};
        end else begin
          if (push) begin
            write_ptr <= (write_ptr == LAST) ? {PTR_W{1'b0}} : write_ptr + 1'b1;
          end
          if (pop) begin
            read_ptr <= (read_ptr == LAST) ? {PTR_W{1'b0}} : read_ptr + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          mem[write_ptr] <= push_data;
        end
      end

      assign head_data = mem[read_ptr];
    end
  endgenerate

endmodule
