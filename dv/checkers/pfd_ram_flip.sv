// Beside every storage array: in each macro model, and in each wrapper whose array is built from
// flops. A read is seen at the falling edge before the rising edge that performs it, so the
// flipped word is the one that read returns.
module pfd_ram_flip_flops #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int WORD  = 36,
    parameter bit STORE = 1'b0
) (
    input logic                     clk,
    input logic                     read,
    input logic [$clog2(DEPTH)-1:0] addr
);

  import pfd_ram_flip_pkg::*;

  if (STORE) begin : g_store
    string path;
    int generation_seen = -1;
    bit selected = 1'b0;
    int reads = 0;

    initial begin
      path = $sformatf("%m");
      if ($test$plusargs("storage_list")) $display("storage %s: %0d x %0d", path, DEPTH, WORD);
    end

    always @(negedge clk) begin
      if (armed && !done && read === 1'b1 && !$isunknown(addr)) begin
        if (generation_seen != generation) begin
          generation_seen = generation;
          selected = contains(path, pattern);
          reads = 0;
        end
        if (selected && reads == skip) begin
          if (parity_bit) g_flops.mem[addr][WIDTH] = ~g_flops.mem[addr][WIDTH];
          else g_flops.mem[addr][0] = ~g_flops.mem[addr][0];
          record(path, int'(addr));
        end
        reads++;
      end
    end
  end

endmodule

module pfd_ram_flip_macro #(
    parameter int DEPTH = 64,
    parameter int WORD  = 32
) (
    input logic                     clk,
    input logic                     read,
    input logic [$clog2(DEPTH)-1:0] addr
);

  import pfd_ram_flip_pkg::*;

  string path;
  int generation_seen = -1;
  bit selected = 1'b0;
  int reads = 0;

  initial begin
    path = $sformatf("%m");
    if ($test$plusargs("storage_list")) $display("storage %s: %0d x %0d", path, DEPTH, WORD);
  end

  always @(negedge clk) begin
    if (armed && !done && read === 1'b1 && !$isunknown(addr)) begin
      if (generation_seen != generation) begin
        generation_seen = generation;
        selected = contains(path, pattern);
        reads = 0;
      end
      if (selected && reads == skip) begin
        u_macro.mem[addr][0] = ~u_macro.mem[addr][0];
        record(path, int'(addr));
      end
      reads++;
    end
  end

endmodule

// arrays of up to 4,096 stored bits are flops inside the wrapper
bind pfd_ram_sp pfd_ram_flip_flops #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .WORD (WIDTH + (WIDTH + 7) / 8),
    .STORE(DEPTH * (WIDTH + (WIDTH + 7) / 8) <= 4096)
) u_flip (
    .clk (clk),
    .read(en && !we),
    .addr(addr)
);

bind pfd_ram_tp pfd_ram_flip_flops #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .WORD (WIDTH + (WIDTH + 7) / 8),
    .STORE(DEPTH * (WIDTH + (WIDTH + 7) / 8) <= 4096)
) u_flip (
    .clk (clk),
    .read(rd_en),
    .addr(rd_addr)
);

// macros
bind fakeram7_128x64 pfd_ram_flip_macro #(.DEPTH(128), .WORD(64)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_2048x39 pfd_ram_flip_macro #(.DEPTH(2048), .WORD(39)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_256x256 pfd_ram_flip_macro #(.DEPTH(256), .WORD(256)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_256x32 pfd_ram_flip_macro #(.DEPTH(256), .WORD(32)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_256x34 pfd_ram_flip_macro #(.DEPTH(256), .WORD(34)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_64x21 pfd_ram_flip_macro #(.DEPTH(64), .WORD(21)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_64x25 pfd_ram_flip_macro #(.DEPTH(64), .WORD(25)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_64x256 pfd_ram_flip_macro #(.DEPTH(64), .WORD(256)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram7_64x28 pfd_ram_flip_macro #(.DEPTH(64), .WORD(28)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram_256x128 pfd_ram_flip_macro #(.DEPTH(256), .WORD(128)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram_256x64 pfd_ram_flip_macro #(.DEPTH(256), .WORD(64)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram_32x46 pfd_ram_flip_macro #(.DEPTH(32), .WORD(46)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram_512x8 pfd_ram_flip_macro #(.DEPTH(512), .WORD(8)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram_64x20 pfd_ram_flip_macro #(.DEPTH(64), .WORD(20)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeram_64x22 pfd_ram_flip_macro #(.DEPTH(64), .WORD(22)) u_flip (.clk(clk), .read(ce_in && !we_in), .addr(addr_in));
bind fakeregfile_32x46 pfd_ram_flip_macro #(.DEPTH(32), .WORD(46)) u_flip (.clk(rclk), .read(ren_in), .addr(raddr_in));
bind fakeregfile_64x64 pfd_ram_flip_macro #(.DEPTH(64), .WORD(64)) u_flip (.clk(rclk), .read(ren_in), .addr(raddr_in));
