module pfd_ctl_desc (
    clk,
    rst_n,
    desc0,
    desc_ants,
    desc_prefix,
    desc_cap,
    desc_bank,
    desc_mode,
    ilv_perm_valid,
    ilv_perm_kind,
    queue_empty_after_free,
    queue_newest_block,
    push_desc,
    push_banks,
    push_tables
);

  `include "pfd_defs.vh"

  localparam integer DATA_W = PFD_AXIL_DATA_W;
  localparam integer BANK_W = 4;
  localparam integer CAP_W = 4;
  localparam integer PREFIX_W = 8;

  input wire clk;
  input wire rst_n;
  input wire [DATA_W-1:0] desc0;
  input wire [PFD_NA-1:0] desc_ants;
  input wire [PREFIX_W-1:0] desc_prefix;
  input wire [PFD_NU*CAP_W-1:0] desc_cap;
  input wire [PFD_NU*BANK_W-1:0] desc_bank;
  input wire [PFD_NU-1:0] desc_mode;
  input wire [PFD_BANKS-1:0] ilv_perm_valid;
  input wire [PFD_BANKS-1:0] ilv_perm_kind;
  input wire queue_empty_after_free;
  input wire [PFD_BLOCK_W-1:0] queue_newest_block;
  output reg [PFD_DESC_W-1:0] push_desc;
  output reg [PFD_BANKS-1:0] push_banks;
  output reg [1:0] push_tables;

  // validation terms that depend on the descriptor registers only
  reg desc_bad_q;
  reg block_after_q;

  wire [PFD_NU-1:0] desc_users = desc0[PFD_D_USERS+:PFD_NU];
  wire [PFD_BLOCK_W-1:0] desc_block = desc0[PFD_D_BLOCK+:PFD_BLOCK_W];
  wire push_invalid = desc_bad_q || (!queue_empty_after_free && !block_after_q);

  // job descriptor
  integer u;
  always @* begin
    push_desc                           = {PFD_DESC_W{1'b0}};
    push_desc[PFD_D_TAG+:PFD_TAG_W]     = desc0[7:0];
    push_desc[PFD_D_BLOCK+:PFD_BLOCK_W] = desc_block;
    push_desc[PFD_D_USERS+:PFD_NU]      = desc_users;
    push_desc[PFD_D_ANTS+:PFD_NA]       = desc_ants;
    push_desc[PFD_D_PREFIX+:PREFIX_W]   = desc_prefix;
    push_desc[PFD_D_INVALID]            = push_invalid;
    push_banks                          = {PFD_BANKS{1'b0}};
    push_tables                         = 2'b00;
    for (u = 0; u < PFD_NU; u = u + 1) begin
      push_desc[PFD_D_USER0+u*PFD_D_USER_W+PFD_D_U_CAP+:CAP_W] = desc_cap[u*CAP_W+:CAP_W];
      push_desc[PFD_D_USER0+u*PFD_D_USER_W+PFD_D_U_BANK+:BANK_W] = desc_bank[u*BANK_W+:BANK_W];
      push_desc[PFD_D_USER0+u*PFD_D_USER_W+PFD_D_U_MODE] = desc_mode[u];
      if (desc_users[u]) begin
        push_banks[desc_bank[u*BANK_W+:BANK_W]] = 1'b1;
        push_tables[desc_mode[u]] = 1'b1;
      end
    end
  end

  // validation, registered ahead of the push
  reg                       desc_bad;
  reg     [PFD_BLOCK_W-1:0] block_difference;
  integer                   v;
  always @* begin
    desc_bad = desc_users == {PFD_NU{1'b0}}
        || desc_prefix < PFD_PREFIX_MIN[PREFIX_W-1:0]
        || desc_prefix > PFD_PREFIX_MAX[PREFIX_W-1:0];
    for (u = 0; u < PFD_NU; u = u + 1) begin
      if (desc_users[u]) begin
        if (desc_cap[u*CAP_W+:CAP_W] == {CAP_W{1'b0}}
            || desc_cap[u*CAP_W+:CAP_W] > PFD_ITER_MAX[CAP_W-1:0]) begin
          desc_bad = 1'b1;
        end
        if (!ilv_perm_valid[desc_bank[u*BANK_W+:BANK_W]]
            || ilv_perm_kind[desc_bank[u*BANK_W+:BANK_W]] != desc_mode[u]) begin
          desc_bad = 1'b1;
        end
        for (v = u + 1; v < PFD_NU; v = v + 1) begin
          if (desc_users[v] && desc_bank[u*BANK_W+:BANK_W] == desc_bank[v*BANK_W+:BANK_W]) begin
            desc_bad = 1'b1;
          end
        end
      end
    end
    block_difference = desc_block - queue_newest_block;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_bad_q    <= 1'b1;
      block_after_q <= 1'b0;
    end else begin
      desc_bad_q    <= desc_bad;
      block_after_q <= block_difference != {PFD_BLOCK_W{1'b0}} && !block_difference[PFD_BLOCK_W-1];
    end
  end

endmodule
