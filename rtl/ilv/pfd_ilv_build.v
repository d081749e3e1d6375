module pfd_ilv_build (
    clk,
    rst_n,
    start,
    start_bank,
    start_kind,
    start_dir,
    start_commit,
    start_count_ok,
    cancel,
    active,
    bank,
    fwd_en,
    fwd_we,
    fwd_addr,
    fwd_wdata,
    inv_en,
    inv_we,
    inv_addr,
    inv_wdata,
    fwd_rdata,
    fwd_perr,
    inv_rdata,
    inv_perr,
    done,
    done_ok,
    done_commit,
    done_dir,
    done_bank
);

  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer POSITIONS = 2048;
  localparam integer FWD_PARTS = 4;
  localparam integer FWD_ADDR_W = 9;
  localparam integer INV_PARTS = 2;
  localparam integer INV_ADDR_W = 10;
  localparam [POS_W-1:0] LAST_BIT = 11'd2047;
  localparam [POS_W-1:0] LAST_SYMBOL = 11'd1023;

  // directions: 0 builds the inverse from T, 1 builds T from the inverse
  localparam DIR_INVERSE = 1'b0;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [BANK_W-1:0] start_bank;
  input wire start_kind;
  input wire start_dir;
  input wire start_commit;
  input wire start_count_ok;
  input wire cancel;
  output wire active;
  output wire [BANK_W-1:0] bank;
  output reg [FWD_PARTS-1:0] fwd_en;
  output reg fwd_we;
  output reg [FWD_ADDR_W-1:0] fwd_addr;
  output reg [POS_W-1:0] fwd_wdata;
  output reg [INV_PARTS-1:0] inv_en;
  output reg inv_we;
  output reg [INV_ADDR_W-1:0] inv_addr;
  output reg [POS_W-1:0] inv_wdata;
  input wire [FWD_PARTS*POS_W-1:0] fwd_rdata;
  input wire fwd_perr;
  input wire [INV_PARTS*POS_W-1:0] inv_rdata;
  input wire inv_perr;
  output wire done;
  output wire done_ok;
  output wire done_commit;
  output wire done_dir;
  output wire [BANK_W-1:0] done_bank;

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

  reg run_q;
  reg [POS_W-1:0] index_q;
  reg [BANK_W-1:0] bank_q;
  reg kind_q;
  reg dir_q;
  reg commit_q;
  reg s1_valid_q;
  reg s1_last_q;
  reg [POS_W-1:0] s1_index_q;
  reg [1:0] s1_part_q;
  reg s2_valid_q;
  reg s2_last_q;
  reg [POS_W-1:0] s2_index_q;
  reg [POS_W-1:0] s2_value_q;
  reg s2_perr_q;
  reg fail_q;
  reg [POSITIONS-1:0] hit_q;
  reg done_q;
  reg done_ok_q;

  wire [POS_W-1:0] last_index = kind_q ? LAST_SYMBOL : LAST_BIT;
  wire [FWD_ADDR_W+1:0] source_place = fwd_place(kind_q, index_q);
  wire [FWD_ADDR_W+1:0] target_place = fwd_place(kind_q, s2_value_q);
  wire quick_fail = start && start_commit && !start_count_ok;

  // source value of stage 1
  wire [    POS_W-1:0] s1_value = dir_q == DIR_INVERSE
      ? fwd_rdata[s1_part_q*POS_W+:POS_W] : inv_rdata[s1_part_q[0]*POS_W+:POS_W];
  wire s1_perr = dir_q == DIR_INVERSE ? fwd_perr : inv_perr;

  // stage 2 check
  wire in_range = !kind_q || !s2_value_q[POS_W-1];
  wire repeated = hit_q[s2_value_q];
  wire fail_next = fail_q || s2_perr_q || !in_range || repeated;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      index_q    <= {POS_W{1'b0}};
      bank_q     <= {BANK_W{1'b0}};
      kind_q     <= 1'b0;
      dir_q      <= DIR_INVERSE;
      commit_q   <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_index_q <= {POS_W{1'b0}};
      s1_part_q  <= 2'd0;
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_index_q <= {POS_W{1'b0}};
      s2_value_q <= {POS_W{1'b0}};
      s2_perr_q  <= 1'b0;
      fail_q     <= 1'b0;
      hit_q      <= {POSITIONS{1'b0}};
      done_q     <= 1'b0;
      done_ok_q  <= 1'b0;
    end else if (cancel) begin
      run_q      <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= quick_fail;
      if (quick_fail) begin
        bank_q    <= start_bank;
        commit_q  <= 1'b1;
        dir_q     <= DIR_INVERSE;
        done_ok_q <= 1'b0;
      end else if (start) begin
        run_q    <= 1'b1;
        index_q  <= {POS_W{1'b0}};
        bank_q   <= start_bank;
        kind_q   <= start_kind;
        dir_q    <= start_dir;
        commit_q <= start_commit;
        fail_q   <= 1'b0;
        hit_q    <= {POSITIONS{1'b0}};
      end else if (run_q) begin
        index_q <= index_q + 1'b1;
        if (index_q == last_index) begin
          run_q <= 1'b0;
        end
      end

      // stage 1, source read returns
      s1_valid_q <= run_q;
      s1_last_q  <= index_q == last_index;
      s1_index_q <= index_q;
      s1_part_q  <= dir_q == DIR_INVERSE ? source_place[FWD_ADDR_W+:2] : {1'b0, index_q[0]};

      // stage 2, destination write and permutation check
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
      s2_index_q <= s1_index_q;
      s2_value_q <= s1_value;
      s2_perr_q  <= s1_perr;
      if (s2_valid_q) begin
        fail_q <= fail_next;
        hit_q[s2_value_q] <= 1'b1;
        if (s2_last_q) begin
          done_q    <= 1'b1;
          done_ok_q <= !fail_next;
        end
      end
    end
  end

  // macro ports: the source read of stage 0 and the destination write of stage 2
  always @* begin
    fwd_en    = {FWD_PARTS{1'b0}};
    fwd_we    = 1'b0;
    fwd_addr  = source_place[FWD_ADDR_W-1:0];
    fwd_wdata = s2_index_q;
    inv_en    = {INV_PARTS{1'b0}};
    inv_we    = 1'b0;
    inv_addr  = index_q[POS_W-1:1];
    inv_wdata = s2_index_q;
    if (dir_q == DIR_INVERSE) begin
      fwd_en[source_place[FWD_ADDR_W+:2]] = run_q;
      inv_en[s2_value_q[0]] = s2_valid_q && in_range;
      inv_we = 1'b1;
      inv_addr = s2_value_q[POS_W-1:1];
    end else begin
      inv_en[index_q[0]] = run_q;
      fwd_en[target_place[FWD_ADDR_W+:2]] = s2_valid_q && in_range;
      fwd_we = 1'b1;
      fwd_addr = target_place[FWD_ADDR_W-1:0];
    end
  end

  assign active      = run_q || s1_valid_q || s2_valid_q;
  assign bank        = bank_q;
  assign done        = done_q;
  assign done_ok     = done_ok_q;
  assign done_commit = commit_q;
  assign done_dir    = dir_q;
  assign done_bank   = bank_q;

endmodule
