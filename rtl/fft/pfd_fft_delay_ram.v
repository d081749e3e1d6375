module pfd_fft_delay_ram #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 36
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head_data,
    output wire             perr
);

  localparam integer ADDR_W = $clog2(DEPTH);

  reg  [ADDR_W-1:0] write_ptr;
  reg  [ADDR_W-1:0] read_ptr;
  reg  [  ADDR_W:0] stored;
  reg               head_valid;
  wire              fetch;

  // the read data register of the RAM is the head, refilled in the cycle it is popped
  assign fetch = (stored != {(ADDR_W + 1) {1'b0}}) && (!head_valid || pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= {ADDR_W{1'b0}};
      read_ptr   <= {ADDR_W{1'b0}};
      stored     <= {(ADDR_W + 1) {1'b0}};
      head_valid <= 1'b0;
    end else if (flush) begin
      write_ptr  <= {ADDR_W{1'b0}};
      read_ptr   <= {ADDR_W{1'b0}};
      stored     <= {(ADDR_W + 1) {1'b0}};
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
      stored     <= stored + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, fetch};
      head_valid <= fetch || (head_valid && !pop);
    end
  end

  pfd_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(write_ptr),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(read_ptr),
      .rd_data(head_data),
      .perr   (perr)
  );

endmodule
