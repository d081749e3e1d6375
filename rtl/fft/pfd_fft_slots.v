module pfd_fft_slots (
    clk,
    rst_n,
    write_valid,
    write_slot,
    write_half,
    write_addr,
    write_data,
    read_valid,
    read_slot,
    read_antenna,
    read_addr,
    read_half_0,
    read_half_1,
    perr
);

  `include "pfd_defs.vh"

  localparam integer PORTS = PFD_NA;
  localparam integer SLOTS = 2;
  localparam integer HALVES = 2;
  localparam integer WORD_W = 4 * PFD_SAMPLE_W;
  localparam integer DEPTH = PFD_N / 4;
  localparam integer ADDR_W = PFD_LOG2N - 2;
  localparam integer ANT_W = 2;
  localparam integer RAMS = SLOTS * PORTS * HALVES;

  input wire clk;
  input wire rst_n;
  input wire [PORTS-1:0] write_valid;
  input wire [PORTS-1:0] write_slot;
  input wire [PORTS-1:0] write_half;
  input wire [PORTS*ADDR_W-1:0] write_addr;
  input wire [PORTS*WORD_W-1:0] write_data;
  input wire read_valid;
  input wire read_slot;
  input wire [ANT_W-1:0] read_antenna;
  input wire [ADDR_W-1:0] read_addr;
  output reg [WORD_W-1:0] read_half_0;
  output reg [WORD_W-1:0] read_half_1;
  output wire perr;

  // one word holds samples 2m and 2m + 1 of one half of a block
  wire [RAMS*WORD_W-1:0] ram_rdata;
  wire [       RAMS-1:0] ram_perr;

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      localparam integer HALF = ram % HALVES;
      localparam integer ANTENNA = (ram / HALVES) % PORTS;
      localparam integer SLOT = ram / (HALVES * PORTS);

      wire              write_here;
      wire              read_here;
      wire [ADDR_W-1:0] addr;

      assign write_here = write_valid[ANTENNA] && (write_slot[ANTENNA] == SLOT[0]) &&
          (write_half[ANTENNA] == HALF[0]);
      assign read_here = read_valid && (read_slot == SLOT[0]) &&
          (read_antenna == ANTENNA[ANT_W-1:0]);
      assign addr = write_here ? write_addr[ANTENNA*ADDR_W+:ADDR_W] : read_addr;

      pfd_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (addr),
          .wdata(write_data[ANTENNA*WORD_W+:WORD_W]),
          .rdata(ram_rdata[ram*WORD_W+:WORD_W]),
          .perr (ram_perr[ram])
      );
    end
  endgenerate

  // read data of the last read
  reg                 data_slot;
  reg     [ANT_W-1:0] data_antenna;
  integer             index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_slot    <= 1'b0;
      data_antenna <= {ANT_W{1'b0}};
    end else if (read_valid) begin
      data_slot    <= read_slot;
      data_antenna <= read_antenna;
    end
  end

  always @* begin
    read_half_0 = {WORD_W{1'b0}};
    read_half_1 = {WORD_W{1'b0}};
    for (index = 0; index < SLOTS * PORTS; index = index + 1) begin
      if ({data_slot, data_antenna} == index[ANT_W:0]) begin
        read_half_0 = ram_rdata[(2*index)*WORD_W+:WORD_W];
        read_half_1 = ram_rdata[(2*index+1)*WORD_W+:WORD_W];
      end
    end
  end

  assign perr = |ram_perr;

endmodule
