module pfd_ilv_perm (
    clk,
    rst_n,
    ctl_perm_cfg_valid,
    ctl_perm_bank,
    ctl_perm_kind,
    ctl_perm_wr_valid,
    ctl_perm_waddr,
    ctl_perm_wdata,
    ctl_perm_commit,
    perm_busy,
    perm_valid,
    perm_kind,
    perm_fail,
    bank_hold,
    lane_rd,
    lane_bank,
    lane_addr,
    lane_busy,
    lane_data,
    gather_rd,
    gather_bank,
    gather_addr,
    gather_busy,
    gather_data,
    perr
);

  `include "pfd_defs.vh"

  localparam integer LANES = 2;
  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer COUNT_W = 12;
  localparam integer FWD_PARTS = 4;
  localparam integer FWD_ADDR_W = 9;
  localparam integer INV_PARTS = 2;
  localparam integer INV_ADDR_W = 10;
  localparam integer FWD_W = FWD_PARTS * POS_W;
  localparam integer INV_W = INV_PARTS * POS_W;
  localparam [COUNT_W-1:0] BIT_LENGTH = 12'd2048;
  localparam [COUNT_W-1:0] SYMBOL_LENGTH = 12'd1024;
  localparam DIR_INVERSE = 1'b0;

  input wire clk;
  input wire rst_n;
  input wire ctl_perm_cfg_valid;
  input wire [BANK_W-1:0] ctl_perm_bank;
  input wire ctl_perm_kind;
  input wire ctl_perm_wr_valid;
  input wire [POS_W-1:0] ctl_perm_waddr;
  input wire [POS_W-1:0] ctl_perm_wdata;
  input wire ctl_perm_commit;
  output wire perm_busy;
  output wire [PFD_BANKS-1:0] perm_valid;
  output wire [PFD_BANKS-1:0] perm_kind;
  output wire perm_fail;
  output wire [PFD_BANKS-1:0] bank_hold;
  input wire [LANES-1:0] lane_rd;
  input wire [LANES*BANK_W-1:0] lane_bank;
  input wire [LANES*INV_ADDR_W-1:0] lane_addr;
  input wire [LANES-1:0] lane_busy;
  output reg [LANES*INV_W-1:0] lane_data;
  input wire gather_rd;
  input wire [BANK_W-1:0] gather_bank;
  input wire [FWD_ADDR_W-1:0] gather_addr;
  input wire gather_busy;
  output reg [FWD_W-1:0] gather_data;
  output wire perr;

  // T layout: part {half, bit 0} and word; bit tables take the half from bit 10,
  // symbol tables from bit 9
  function [FWD_ADDR_W+1:0] fwd_place;
    input kind;
    input [POS_W-1:0] position;
    begin
      fwd_place = kind ? {position[9], position[0], 1'b0, position[8:1]}
          : {position[10], position[0], position[9:1]};
    end
  endfunction

  // bank flags
  reg [PFD_BANKS-1:0] valid_q;
  reg [PFD_BANKS-1:0] kind_q;
  reg [PFD_BANKS-1:0] fwd_bad_q;
  reg [PFD_BANKS-1:0] inv_bad_q;

  // table load
  reg [BANK_W-1:0] load_bank_q;
  reg load_kind_q;
  reg [COUNT_W-1:0] load_count_q;
  reg commit_pending_q;
  reg [BANK_W-1:0] commit_bank_q;
  reg commit_kind_q;
  reg commit_count_ok_q;
  reg fail_q;

  // builder
  wire build_active;
  wire [BANK_W-1:0] build_bank;
  wire [FWD_PARTS-1:0] build_fwd_en;
  wire build_fwd_we;
  wire [FWD_ADDR_W-1:0] build_fwd_addr;
  wire [POS_W-1:0] build_fwd_wdata;
  wire [INV_PARTS-1:0] build_inv_en;
  wire build_inv_we;
  wire [INV_ADDR_W-1:0] build_inv_addr;
  wire [POS_W-1:0] build_inv_wdata;
  reg [FWD_W-1:0] build_fwd_rdata;
  reg build_fwd_perr;
  reg [INV_W-1:0] build_inv_rdata;
  reg build_inv_perr;
  wire build_done;
  wire build_done_ok;
  wire build_done_commit;
  wire build_done_dir;
  wire [BANK_W-1:0] build_done_bank;

  // banks
  wire [PFD_BANKS*FWD_W-1:0] bank_fwd_rdata;
  wire [PFD_BANKS-1:0] bank_fwd_perr;
  wire [PFD_BANKS*INV_W-1:0] bank_inv_rdata;
  wire [PFD_BANKS-1:0] bank_inv_perr;

  wire [COUNT_W-1:0] load_length = load_kind_q ? SYMBOL_LENGTH : BIT_LENGTH;
  wire load_write = ctl_perm_wr_valid && load_count_q < load_length;
  wire [FWD_ADDR_W+1:0] load_place = fwd_place(load_kind_q, ctl_perm_waddr);
  wire [FWD_PARTS-1:0] load_sel = {{(FWD_PARTS - 1) {1'b0}}, 1'b1} << load_place[FWD_ADDR_W+:2];

  // rebuild candidates, lowest bank first
  reg [PFD_BANKS-1:0] in_use;
  reg [PFD_BANKS-1:0] candidates;
  reg [BANK_W-1:0] rebuild_bank;
  integer b;
  always @* begin
    in_use = {PFD_BANKS{1'b0}};
    for (b = 0; b < LANES; b = b + 1) begin
      if (lane_busy[b]) begin
        in_use[lane_bank[b*BANK_W+:BANK_W]] = 1'b1;
      end
    end
    if (gather_busy) begin
      in_use[gather_bank] = 1'b1;
    end
    candidates = valid_q & (fwd_bad_q ^ inv_bad_q) & ~in_use;
    if (ctl_perm_cfg_valid) begin
      candidates[ctl_perm_bank] = 1'b0;
    end
    rebuild_bank = {BANK_W{1'b0}};
    for (b = PFD_BANKS - 1; b >= 0; b = b - 1) begin
      if (candidates[b]) begin
        rebuild_bank = b[BANK_W-1:0];
      end
    end
  end

  wire builder_idle = !build_active && !build_done;
  wire start_commit = builder_idle && commit_pending_q;
  wire start_rebuild = builder_idle && !commit_pending_q && |candidates;
  wire cancel = ctl_perm_cfg_valid && build_active && !build_done_commit
      && build_bank == ctl_perm_bank;

  pfd_ilv_build u_build (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_commit || start_rebuild),
      .start_bank    (start_commit ? commit_bank_q : rebuild_bank),
      .start_kind    (start_commit ? commit_kind_q : kind_q[rebuild_bank]),
      .start_dir     (start_commit ? DIR_INVERSE : !inv_bad_q[rebuild_bank]),
      .start_commit  (start_commit),
      .start_count_ok(commit_count_ok_q),
      .cancel        (cancel),
      .active        (build_active),
      .bank          (build_bank),
      .fwd_en        (build_fwd_en),
      .fwd_we        (build_fwd_we),
      .fwd_addr      (build_fwd_addr),
      .fwd_wdata     (build_fwd_wdata),
      .inv_en        (build_inv_en),
      .inv_we        (build_inv_we),
      .inv_addr      (build_inv_addr),
      .inv_wdata     (build_inv_wdata),
      .fwd_rdata     (build_fwd_rdata),
      .fwd_perr      (build_fwd_perr),
      .inv_rdata     (build_inv_rdata),
      .inv_perr      (build_inv_perr),
      .done          (build_done),
      .done_ok       (build_done_ok),
      .done_commit   (build_done_commit),
      .done_dir      (build_done_dir),
      .done_bank     (build_done_bank)
  );

  // flags and load state
  wire [PFD_BANKS-1:0] fwd_bad_next = fwd_bad_q | (bank_fwd_perr & valid_q);
  wire [PFD_BANKS-1:0] inv_bad_next = inv_bad_q | (bank_inv_perr & valid_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q           <= {PFD_BANKS{1'b0}};
      kind_q            <= {PFD_BANKS{1'b0}};
      fwd_bad_q         <= {PFD_BANKS{1'b0}};
      inv_bad_q         <= {PFD_BANKS{1'b0}};
      load_bank_q       <= {BANK_W{1'b0}};
      load_kind_q       <= 1'b0;
      load_count_q      <= {COUNT_W{1'b0}};
      commit_pending_q  <= 1'b0;
      commit_bank_q     <= {BANK_W{1'b0}};
      commit_kind_q     <= 1'b0;
      commit_count_ok_q <= 1'b0;
      fail_q            <= 1'b0;
    end else begin
      // damage to both directions invalidates the bank
      valid_q <= valid_q & ~(fwd_bad_next & inv_bad_next);
      fwd_bad_q <= fwd_bad_next & ~(fwd_bad_next & inv_bad_next);
      inv_bad_q <= inv_bad_next & ~(fwd_bad_next & inv_bad_next);

      fail_q <= build_done && build_done_commit && !build_done_ok;
      if (build_done && build_done_commit) begin
        valid_q[build_done_bank] <= build_done_ok;
      end
      if (build_done && !build_done_commit && build_done_ok) begin
        if (build_done_dir == DIR_INVERSE) begin
          inv_bad_q[build_done_bank] <= 1'b0;
        end else begin
          fwd_bad_q[build_done_bank] <= 1'b0;
        end
      end

      if (ctl_perm_cfg_valid) begin
        valid_q[ctl_perm_bank]   <= 1'b0;
        kind_q[ctl_perm_bank]    <= ctl_perm_kind;
        fwd_bad_q[ctl_perm_bank] <= 1'b0;
        inv_bad_q[ctl_perm_bank] <= 1'b0;
        load_bank_q              <= ctl_perm_bank;
        load_kind_q              <= ctl_perm_kind;
        load_count_q             <= {COUNT_W{1'b0}};
      end else if (ctl_perm_wr_valid && load_count_q != {COUNT_W{1'b1}}) begin
        load_count_q <= load_count_q + 1'b1;
      end

      if (ctl_perm_commit) begin
        commit_pending_q  <= 1'b1;
        commit_bank_q     <= load_bank_q;
        commit_kind_q     <= load_kind_q;
        commit_count_ok_q <= load_count_q == load_length;
      end else if (start_commit) begin
        commit_pending_q <= 1'b0;
      end
    end
  end

  // banks
  genvar g;
  generate
    for (g = 0; g < PFD_BANKS; g = g + 1) begin : g_bank
      pfd_ilv_bank #(
          .BANK(g)
      ) u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .build_active   (build_active),
          .build_bank     (build_bank),
          .build_fwd_en   (build_fwd_en),
          .build_fwd_we   (build_fwd_we),
          .build_fwd_addr (build_fwd_addr),
          .build_fwd_wdata(build_fwd_wdata),
          .build_inv_en   (build_inv_en),
          .build_inv_we   (build_inv_we),
          .build_inv_addr (build_inv_addr),
          .build_inv_wdata(build_inv_wdata),
          .load_valid     (load_write),
          .load_bank      (load_bank_q),
          .load_sel       (load_sel),
          .load_addr      (load_place[FWD_ADDR_W-1:0]),
          .load_wdata     (ctl_perm_wdata),
          .gather_rd      (gather_rd),
          .gather_bank    (gather_bank),
          .gather_addr    (gather_addr),
          .lane_rd        (lane_rd),
          .lane_bank      (lane_bank),
          .lane_addr      (lane_addr),
          .fwd_rdata      (bank_fwd_rdata[g*FWD_W+:FWD_W]),
          .fwd_perr       (bank_fwd_perr[g]),
          .inv_rdata      (bank_inv_rdata[g*INV_W+:INV_W]),
          .inv_perr       (bank_inv_perr[g])
      );
    end
  endgenerate

  // read data back to each reader, selected by the bank of its last read
  reg     [LANES*BANK_W-1:0] lane_read_bank_q;
  reg     [      BANK_W-1:0] gather_read_bank_q;
  integer                    l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_read_bank_q   <= {(LANES * BANK_W) {1'b0}};
      gather_read_bank_q <= {BANK_W{1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (lane_rd[l]) begin
          lane_read_bank_q[l*BANK_W+:BANK_W] <= lane_bank[l*BANK_W+:BANK_W];
        end
      end
      if (gather_rd) begin
        gather_read_bank_q <= gather_bank;
      end
    end
  end

  always @* begin
    lane_data       = {(LANES * INV_W) {1'b0}};
    gather_data     = {FWD_W{1'b0}};
    build_fwd_rdata = {FWD_W{1'b0}};
    build_inv_rdata = {INV_W{1'b0}};
    build_fwd_perr  = 1'b0;
    build_inv_perr  = 1'b0;
    for (b = 0; b < PFD_BANKS; b = b + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (lane_read_bank_q[l*BANK_W+:BANK_W] == b[BANK_W-1:0]) begin
          lane_data[l*INV_W+:INV_W] = lane_data[l*INV_W+:INV_W] | bank_inv_rdata[b*INV_W+:INV_W];
        end
      end
      if (gather_read_bank_q == b[BANK_W-1:0]) begin
        gather_data = gather_data | bank_fwd_rdata[b*FWD_W+:FWD_W];
      end
      if (build_bank == b[BANK_W-1:0]) begin
        build_fwd_rdata = build_fwd_rdata | bank_fwd_rdata[b*FWD_W+:FWD_W];
        build_inv_rdata = build_inv_rdata | bank_inv_rdata[b*INV_W+:INV_W];
        build_fwd_perr  = build_fwd_perr | bank_fwd_perr[b];
        build_inv_perr  = build_inv_perr | bank_inv_perr[b];
      end
    end
  end

  // a bank waits while its rebuild is due or running
  reg [PFD_BANKS-1:0] hold;
  always @* begin
    hold = valid_q & (fwd_bad_q ^ inv_bad_q);
    if (build_active) begin
      hold[build_bank] = 1'b1;
    end
  end

  assign bank_hold  = hold;
  assign perm_busy  = build_active || build_done || commit_pending_q;
  assign perm_valid = valid_q;
  assign perm_kind  = kind_q;
  assign perm_fail  = fail_q;
  assign perr       = |{bank_fwd_perr, bank_inv_perr};

endmodule
