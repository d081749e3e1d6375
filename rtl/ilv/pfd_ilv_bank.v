module pfd_ilv_bank (
    clk,
    rst_n,
    build_active,
    build_bank,
    build_fwd_en,
    build_fwd_we,
    build_fwd_addr,
    build_fwd_wdata,
    build_inv_en,
    build_inv_we,
    build_inv_addr,
    build_inv_wdata,
    load_valid,
    load_bank,
    load_sel,
    load_addr,
    load_wdata,
    gather_rd,
    gather_bank,
    gather_addr,
    lane_rd,
    lane_bank,
    lane_addr,
    fwd_rdata,
    fwd_perr,
    inv_rdata,
    inv_perr
);

  parameter integer BANK = 0;

  localparam integer LANES = 2;
  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer FWD_PARTS = 4;
  localparam integer FWD_DEPTH = 512;
  localparam integer FWD_ADDR_W = 9;
  localparam integer INV_PARTS = 2;
  localparam integer INV_DEPTH = 1024;
  localparam integer INV_ADDR_W = 10;
  localparam [BANK_W-1:0] INDEX = BANK[BANK_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire build_active;
  input wire [BANK_W-1:0] build_bank;
  input wire [FWD_PARTS-1:0] build_fwd_en;
  input wire build_fwd_we;
  input wire [FWD_ADDR_W-1:0] build_fwd_addr;
  input wire [POS_W-1:0] build_fwd_wdata;
  input wire [INV_PARTS-1:0] build_inv_en;
  input wire build_inv_we;
  input wire [INV_ADDR_W-1:0] build_inv_addr;
  input wire [POS_W-1:0] build_inv_wdata;
  input wire load_valid;
  input wire [BANK_W-1:0] load_bank;
  input wire [FWD_PARTS-1:0] load_sel;
  input wire [FWD_ADDR_W-1:0] load_addr;
  input wire [POS_W-1:0] load_wdata;
  input wire gather_rd;
  input wire [BANK_W-1:0] gather_bank;
  input wire [FWD_ADDR_W-1:0] gather_addr;
  input wire [LANES-1:0] lane_rd;
  input wire [LANES*BANK_W-1:0] lane_bank;
  input wire [LANES*INV_ADDR_W-1:0] lane_addr;
  output wire [FWD_PARTS*POS_W-1:0] fwd_rdata;
  output wire fwd_perr;
  output wire [INV_PARTS*POS_W-1:0] inv_rdata;
  output wire inv_perr;

  // owners of this bank, the builder first
  wire own_build = build_active && build_bank == INDEX;
  wire own_load = load_valid && load_bank == INDEX;
  wire own_gather = gather_rd && gather_bank == INDEX;
  wire own_lane0 = lane_rd[0] && lane_bank[0+:BANK_W] == INDEX;
  wire own_lane1 = lane_rd[1] && lane_bank[BANK_W+:BANK_W] == INDEX;

  wire [FWD_PARTS-1:0] fwd_part_perr;
  wire [INV_PARTS-1:0] inv_part_perr;

  genvar part;
  generate
    // forward table T, channel position to code position
    for (part = 0; part < FWD_PARTS; part = part + 1) begin : g_fwd
      wire en = own_build ? build_fwd_en[part] : own_load ? load_sel[part] : own_gather;
      wire we = own_build ? build_fwd_we : own_load;
      wire [FWD_ADDR_W-1:0] addr = own_build ? build_fwd_addr : own_load ? load_addr : gather_addr;
      wire [POS_W-1:0] wdata = own_build ? build_fwd_wdata : load_wdata;

      pfd_ram_sp #(
          .DEPTH(FWD_DEPTH),
          .WIDTH(POS_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(fwd_rdata[part*POS_W+:POS_W]),
          .perr (fwd_part_perr[part])
      );
    end

    // inverse table, code position to channel position
    for (part = 0; part < INV_PARTS; part = part + 1) begin : g_inv
      wire en = own_build ? build_inv_en[part] : own_lane0 || own_lane1;
      wire we = own_build && build_inv_we;
      wire [INV_ADDR_W-1:0] addr = own_build ? build_inv_addr
          : own_lane0 ? lane_addr[0+:INV_ADDR_W] : lane_addr[INV_ADDR_W+:INV_ADDR_W];

      pfd_ram_sp #(
          .DEPTH(INV_DEPTH),
          .WIDTH(POS_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(build_inv_wdata),
          .rdata(inv_rdata[part*POS_W+:POS_W]),
          .perr (inv_part_perr[part])
      );
    end
  endgenerate

  assign fwd_perr = |fwd_part_perr;
  assign inv_perr = |inv_part_perr;

endmodule
