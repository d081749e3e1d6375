module pfd_ctl_regs (
    clk,
    rst_n,
    wr_exec,
    wr_addr,
    wr_data,
    wr_strb,
    wr_err,
    rd_addr,
    rd_data,
    rd_err,
    desc0,
    desc_ants,
    desc_prefix,
    desc_cap,
    desc_bank,
    desc_mode,
    push_valid,
    push_refused,
    table_refused,
    abort_write,
    irq_status_clear,
    irq_enable_write,
    cycles_max_clear,
    queue_count,
    record_sent,
    busy_banks,
    busy_tables,
    irq_status,
    irq_enable,
    push_count,
    cnt_jobs,
    cnt_crc_fail,
    cnt_pivot,
    cnt_sat,
    cnt_refused,
    cnt_failed,
    cycles_last,
    cycles_max,
    ctl_enable,
    ctl_pivot_floor,
    ctl_abort_valid,
    ctl_abort_all,
    ctl_abort_tag,
    ctl_rx_timeout,
    ctl_proc_timeout,
    ctl_perm_cfg_valid,
    ctl_perm_bank,
    ctl_perm_kind,
    ctl_perm_wr_valid,
    ctl_perm_waddr,
    ctl_perm_wdata,
    ctl_perm_commit,
    ilv_perm_busy,
    ilv_perm_rebuild,
    ilv_build_bank,
    ilv_perm_valid,
    ilv_perm_kind,
    ctl_trellis_wr_valid,
    ctl_trellis_table,
    ctl_trellis_state,
    ctl_trellis_branch,
    ctl_trellis_wdata,
    dec_trellis_rdata,
    sch_busy_rx,
    sch_busy_proc
);

  `include "pfd_defs.vh"

  localparam integer ADDR_W = PFD_AXIL_ADDR_W;
  localparam integer DATA_W = PFD_AXIL_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer BANK_W = 4;
  localparam integer CAP_W = 4;
  localparam integer PREFIX_W = 8;
  localparam integer POS_W = 11;
  localparam integer TRELLIS_W = 16;
  localparam integer IRQ_W = 7;
  localparam integer COUNT_W = 5;

  // register map
  localparam [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam [ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam [ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam [ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00c;
  localparam [ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam [ADDR_W-1:0] ADDR_ABORT = 12'h014;
  localparam [ADDR_W-1:0] ADDR_TIMEOUT = 12'h018;
  localparam [ADDR_W-1:0] ADDR_WATCHDOG = 12'h01c;
  localparam [ADDR_W-1:0] ADDR_DESC0 = 12'h020;
  localparam [ADDR_W-1:0] ADDR_DESC1 = 12'h024;
  localparam [ADDR_W-1:0] ADDR_DESC2 = 12'h028;
  localparam [ADDR_W-1:0] ADDR_DESC3 = 12'h02c;
  localparam [ADDR_W-1:0] ADDR_DESC4 = 12'h030;
  localparam [ADDR_W-1:0] ADDR_DESC5 = 12'h034;
  localparam [ADDR_W-1:0] ADDR_PUSH = 12'h038;
  localparam [ADDR_W-1:0] ADDR_PUSH_COUNT = 12'h03c;
  localparam [ADDR_W-1:0] ADDR_PIVOT_FLOOR = 12'h040;
  localparam [ADDR_W-1:0] ADDR_PERM_CTRL = 12'h050;
  localparam [ADDR_W-1:0] ADDR_PERM_DATA = 12'h054;
  localparam [ADDR_W-1:0] ADDR_PERM_COMMIT = 12'h058;
  localparam [ADDR_W-1:0] ADDR_PERM_VALID = 12'h05c;
  localparam [ADDR_W-1:0] ADDR_TRELLIS_ADDR = 12'h060;
  localparam [ADDR_W-1:0] ADDR_TRELLIS_DATA = 12'h064;
  localparam [ADDR_W-1:0] ADDR_CNT_JOBS = 12'h070;
  localparam [ADDR_W-1:0] ADDR_CNT_CRC_FAIL = 12'h074;
  localparam [ADDR_W-1:0] ADDR_CNT_PIVOT = 12'h078;
  localparam [ADDR_W-1:0] ADDR_CNT_SAT = 12'h07c;
  localparam [ADDR_W-1:0] ADDR_CNT_REFUSED = 12'h080;
  localparam [ADDR_W-1:0] ADDR_CNT_FAILED = 12'h084;
  localparam [ADDR_W-1:0] ADDR_CYCLES_LAST = 12'h088;
  localparam [ADDR_W-1:0] ADDR_CYCLES_MAX = 12'h08c;

  localparam [DATA_W-1:0] ID_VALUE = 32'h5046_4445;
  localparam [PFD_FLOOR_W-1:0] FLOOR_RESET = 17'd64;
  localparam [PFD_FLOOR_W-1:0] FLOOR_MIN = PFD_FLOOR_MIN[PFD_FLOOR_W-1:0];
  localparam [TRELLIS_W-1:0] TRELLIS_MASK = 16'hf7f1;

  input wire clk;
  input wire rst_n;
  input wire wr_exec;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [DATA_W-1:0] wr_data;
  input wire [STRB_W-1:0] wr_strb;
  output wire wr_err;
  input wire [ADDR_W-1:0] rd_addr;
  output reg [DATA_W-1:0] rd_data;
  output reg rd_err;
  output wire [DATA_W-1:0] desc0;
  output wire [PFD_NA-1:0] desc_ants;
  output wire [PREFIX_W-1:0] desc_prefix;
  output wire [PFD_NU*CAP_W-1:0] desc_cap;
  output wire [PFD_NU*BANK_W-1:0] desc_bank;
  output wire [PFD_NU-1:0] desc_mode;
  output wire push_valid;
  output wire push_refused;
  output wire table_refused;
  output wire abort_write;
  output wire irq_status_clear;
  output wire irq_enable_write;
  output wire cycles_max_clear;
  input wire [COUNT_W-1:0] queue_count;
  input wire record_sent;
  input wire [PFD_BANKS-1:0] busy_banks;
  input wire [1:0] busy_tables;
  input wire [IRQ_W-1:0] irq_status;
  input wire [IRQ_W-1:0] irq_enable;
  input wire [DATA_W-1:0] push_count;
  input wire [DATA_W-1:0] cnt_jobs;
  input wire [DATA_W-1:0] cnt_crc_fail;
  input wire [DATA_W-1:0] cnt_pivot;
  input wire [DATA_W-1:0] cnt_sat;
  input wire [DATA_W-1:0] cnt_refused;
  input wire [DATA_W-1:0] cnt_failed;
  input wire [DATA_W-1:0] cycles_last;
  input wire [DATA_W-1:0] cycles_max;
  output wire ctl_enable;
  output wire [PFD_FLOOR_W-1:0] ctl_pivot_floor;
  output wire ctl_abort_valid;
  output wire ctl_abort_all;
  output wire [PFD_TAG_W-1:0] ctl_abort_tag;
  output wire [DATA_W-1:0] ctl_rx_timeout;
  output wire [DATA_W-1:0] ctl_proc_timeout;
  output wire ctl_perm_cfg_valid;
  output wire [BANK_W-1:0] ctl_perm_bank;
  output wire ctl_perm_kind;
  output wire ctl_perm_wr_valid;
  output wire [POS_W-1:0] ctl_perm_waddr;
  output wire [POS_W-1:0] ctl_perm_wdata;
  output wire ctl_perm_commit;
  input wire ilv_perm_busy;
  input wire ilv_perm_rebuild;
  input wire [BANK_W-1:0] ilv_build_bank;
  input wire [PFD_BANKS-1:0] ilv_perm_valid;
  input wire [PFD_BANKS-1:0] ilv_perm_kind;
  output wire ctl_trellis_wr_valid;
  output wire ctl_trellis_table;
  output wire [3:0] ctl_trellis_state;
  output wire [2:0] ctl_trellis_branch;
  output wire [TRELLIS_W-1:0] ctl_trellis_wdata;
  input wire [2*TRELLIS_W-1:0] dec_trellis_rdata;
  input wire sch_busy_rx;
  input wire sch_busy_proc;

  // registers
  reg ctrl_enable_q;
  reg [DATA_W-1:0] desc0_q;
  reg [PFD_NA-1:0] desc_ants_q;
  reg [PREFIX_W-1:0] desc_prefix_q;
  reg [PFD_NU*CAP_W-1:0] desc_cap_q;
  reg [PFD_NU*BANK_W-1:0] desc_bank_q;
  reg [PFD_NU-1:0] desc_mode_q;
  reg [PFD_FLOOR_W-1:0] pivot_floor_q;
  reg [DATA_W-1:0] rx_timeout_q;
  reg [DATA_W-1:0] proc_timeout_q;
  reg [BANK_W-1:0] perm_bank_q;
  reg perm_kind_q;
  reg [POS_W-1:0] perm_addr_q;
  reg trellis_table_q;
  reg [3:0] trellis_state_q;
  reg [2:0] trellis_branch_q;

  // pulses to the other units
  reg abort_valid_q;
  reg abort_all_q;
  reg [PFD_TAG_W-1:0] abort_tag_q;
  reg perm_cfg_q;
  reg perm_wr_q;
  reg [POS_W-1:0] perm_waddr_q;
  reg [POS_W-1:0] perm_wdata_q;
  reg perm_commit_q;
  reg trellis_wr_q;
  reg [TRELLIS_W-1:0] trellis_wdata_q;

  // write decode
  wire wr_full = wr_strb == {STRB_W{1'b1}};
  wire sel_ctrl = wr_addr == ADDR_CTRL;
  wire sel_irq_status = wr_addr == ADDR_IRQ_STATUS;
  wire sel_irq_enable = wr_addr == ADDR_IRQ_ENABLE;
  wire sel_abort = wr_addr == ADDR_ABORT;
  wire sel_timeout = wr_addr == ADDR_TIMEOUT;
  wire sel_watchdog = wr_addr == ADDR_WATCHDOG;
  wire sel_desc0 = wr_addr == ADDR_DESC0;
  wire sel_desc1 = wr_addr == ADDR_DESC1;
  wire sel_desc2 = wr_addr == ADDR_DESC2;
  wire sel_desc3 = wr_addr == ADDR_DESC3;
  wire sel_desc4 = wr_addr == ADDR_DESC4;
  wire sel_desc5 = wr_addr == ADDR_DESC5;
  wire sel_push = wr_addr == ADDR_PUSH;
  wire sel_pivot_floor = wr_addr == ADDR_PIVOT_FLOOR;
  wire sel_perm_ctrl = wr_addr == ADDR_PERM_CTRL;
  wire sel_perm_data = wr_addr == ADDR_PERM_DATA;
  wire sel_perm_commit = wr_addr == ADDR_PERM_COMMIT;
  wire sel_trellis_addr = wr_addr == ADDR_TRELLIS_ADDR;
  wire sel_trellis_data = wr_addr == ADDR_TRELLIS_DATA;
  wire sel_cycles_max = wr_addr == ADDR_CYCLES_MAX;
  wire sel_read_only = wr_addr == ADDR_ID || wr_addr == ADDR_STATUS
      || wr_addr == ADDR_PUSH_COUNT || wr_addr == ADDR_PERM_VALID || wr_addr == ADDR_CNT_JOBS
      || wr_addr == ADDR_CNT_CRC_FAIL || wr_addr == ADDR_CNT_PIVOT || wr_addr == ADDR_CNT_SAT
      || wr_addr == ADDR_CNT_REFUSED || wr_addr == ADDR_CNT_FAILED
      || wr_addr == ADDR_CYCLES_LAST;
  wire wr_mapped = sel_ctrl || sel_irq_status || sel_irq_enable || sel_abort || sel_timeout
      || sel_watchdog || sel_desc0 || sel_desc1 || sel_desc2 || sel_desc3 || sel_desc4 || sel_desc5 || sel_push
      || sel_pivot_floor || sel_perm_ctrl || sel_perm_data || sel_perm_commit
      || sel_trellis_addr || sel_trellis_data || sel_cycles_max || sel_read_only;

  wire wr_do = wr_exec && wr_full && wr_mapped;

  // refusals
  wire build_busy = ilv_perm_busy || perm_commit_q;

  // bank of the build or rebuild in progress, zero with neither
  wire [BANK_W-1:0] build_bank = perm_commit_q && !ilv_perm_rebuild ? perm_bank_q : ilv_build_bank;
  wire queue_full = queue_count == PFD_QUEUE_DEPTH[COUNT_W-1:0] && !record_sent;
  wire push_refuse = queue_full || desc_ants_q == {PFD_NA{1'b0}};
  wire perm_ctrl_refused = busy_banks[wr_data[BANK_W-1:0]] || build_busy;
  wire perm_load_refused = busy_banks[perm_bank_q] || build_busy;
  wire trellis_refused = busy_tables[trellis_table_q];
  wire table_refuse = (sel_perm_ctrl && perm_ctrl_refused)
      || ((sel_perm_data || sel_perm_commit) && perm_load_refused)
      || (sel_trellis_data && trellis_refused);

  assign wr_err = !wr_full || !wr_mapped || (sel_push && push_refuse) || table_refuse;

  wire perm_ctrl_do = wr_do && sel_perm_ctrl && !perm_ctrl_refused;
  wire perm_data_do = wr_do && sel_perm_data && !perm_load_refused;
  wire perm_commit_do = wr_do && sel_perm_commit && !perm_load_refused;
  wire trellis_data_do = wr_do && sel_trellis_data && !trellis_refused;

  assign push_valid = wr_do && sel_push && !push_refuse;
  assign push_refused = wr_do && sel_push && push_refuse;
  assign table_refused = wr_do && table_refuse;
  assign abort_write = wr_do && sel_abort;
  assign irq_status_clear = wr_do && sel_irq_status;
  assign irq_enable_write = wr_do && sel_irq_enable;
  assign cycles_max_clear = wr_do && sel_cycles_max;

  // register writes
  integer h;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q    <= 1'b0;
      desc0_q          <= {DATA_W{1'b0}};
      desc_ants_q      <= {PFD_NA{1'b0}};
      desc_prefix_q    <= {PREFIX_W{1'b0}};
      desc_cap_q       <= {(PFD_NU * CAP_W) {1'b0}};
      desc_bank_q      <= {(PFD_NU * BANK_W) {1'b0}};
      desc_mode_q      <= {PFD_NU{1'b0}};
      pivot_floor_q    <= FLOOR_RESET;
      rx_timeout_q     <= {DATA_W{1'b0}};
      proc_timeout_q   <= {DATA_W{1'b0}};
      perm_bank_q      <= {BANK_W{1'b0}};
      perm_kind_q      <= 1'b0;
      perm_addr_q      <= {POS_W{1'b0}};
      trellis_table_q  <= 1'b0;
      trellis_state_q  <= 4'd0;
      trellis_branch_q <= 3'd0;
    end else if (wr_do) begin
      if (sel_ctrl) begin
        ctrl_enable_q <= wr_data[0];
      end
      if (sel_timeout) begin
        rx_timeout_q <= wr_data;
      end
      if (sel_watchdog) begin
        proc_timeout_q <= wr_data;
      end
      if (sel_desc0) begin
        desc0_q <= wr_data;
      end
      if (sel_desc1) begin
        desc_ants_q   <= wr_data[PFD_NA-1:0];
        desc_prefix_q <= wr_data[8+:PREFIX_W];
      end
      for (h = 0; h < PFD_NU; h = h + 1) begin
        if ((h / 2 == 0 && sel_desc2) || (h / 2 == 1 && sel_desc3)
            || (h / 2 == 2 && sel_desc4) || (h / 2 == 3 && sel_desc5)) begin
          desc_cap_q[h*CAP_W+:CAP_W]    <= wr_data[(h%2)*16+:CAP_W];
          desc_bank_q[h*BANK_W+:BANK_W] <= wr_data[(h%2)*16+4+:BANK_W];
          desc_mode_q[h]                <= wr_data[(h%2)*16+8];
        end
      end
      if (sel_pivot_floor) begin
        pivot_floor_q <= wr_data[PFD_FLOOR_W-1:0];
      end
      if (perm_ctrl_do) begin
        perm_bank_q <= wr_data[BANK_W-1:0];
        perm_kind_q <= wr_data[BANK_W];
        perm_addr_q <= {POS_W{1'b0}};
      end
      if (perm_data_do) begin
        perm_addr_q <= perm_addr_q + 1'b1;
      end
      if (sel_trellis_addr) begin
        trellis_table_q  <= wr_data[0];
        trellis_state_q  <= wr_data[7:4];
        trellis_branch_q <= wr_data[10:8];
      end
    end
  end

  // pulses, one cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q   <= 1'b0;
      abort_all_q     <= 1'b0;
      abort_tag_q     <= {PFD_TAG_W{1'b0}};
      perm_cfg_q      <= 1'b0;
      perm_wr_q       <= 1'b0;
      perm_waddr_q    <= {POS_W{1'b0}};
      perm_wdata_q    <= {POS_W{1'b0}};
      perm_commit_q   <= 1'b0;
      trellis_wr_q    <= 1'b0;
      trellis_wdata_q <= {TRELLIS_W{1'b0}};
    end else begin
      abort_valid_q <= abort_write;
      perm_cfg_q    <= perm_ctrl_do;
      perm_wr_q     <= perm_data_do;
      perm_commit_q <= perm_commit_do;
      trellis_wr_q  <= trellis_data_do;
      if (abort_write) begin
        abort_all_q <= wr_data[8];
        abort_tag_q <= wr_data[PFD_TAG_W-1:0];
      end
      if (perm_data_do) begin
        perm_waddr_q <= perm_addr_q;
        perm_wdata_q <= wr_data[POS_W-1:0];
      end
      if (trellis_data_do) begin
        trellis_wdata_q <= wr_data[TRELLIS_W-1:0] & TRELLIS_MASK;
      end
    end
  end

  // reads
  reg     [DATA_W-1:0] desc_pair;
  reg     [       1:0] pair_index;
  integer              p;
  integer              user;
  always @* begin
    desc_pair  = {DATA_W{1'b0}};
    pair_index = rd_addr[3:2] - 2'd2;
    for (p = 0; p < 2; p = p + 1) begin
      user = 2 * pair_index + p;
      desc_pair[p*16+:16] = {
        7'd0, desc_mode_q[user], desc_bank_q[user*BANK_W+:BANK_W], desc_cap_q[user*CAP_W+:CAP_W]
      };
    end
  end

  // both tables' entries come from pfd_dec, so that the table bit stays out of that unit's path
  wire [TRELLIS_W-1:0] trellis_rdata = dec_trellis_rdata[trellis_table_q*TRELLIS_W+:TRELLIS_W];

  always @* begin
    rd_err  = 1'b0;
    rd_data = {DATA_W{1'b0}};
    case (rd_addr)
      ADDR_ID: rd_data = ID_VALUE;
      ADDR_CTRL: rd_data = {31'd0, ctrl_enable_q};
      ADDR_STATUS:
      rd_data = {
        8'd0,
        build_bank,
        2'd0,
        ilv_perm_rebuild,
        build_busy,
        6'd0,
        sch_busy_rx,
        sch_busy_proc,
        3'd0,
        queue_count
      };
      ADDR_IRQ_STATUS: rd_data = {{(DATA_W - IRQ_W) {1'b0}}, irq_status};
      ADDR_IRQ_ENABLE: rd_data = {{(DATA_W - IRQ_W) {1'b0}}, irq_enable};
      ADDR_ABORT, ADDR_PUSH, ADDR_PERM_DATA, ADDR_PERM_COMMIT: rd_data = {DATA_W{1'b0}};
      ADDR_TIMEOUT: rd_data = rx_timeout_q;
      ADDR_WATCHDOG: rd_data = proc_timeout_q;
      ADDR_DESC0: rd_data = desc0_q;
      ADDR_DESC1: rd_data = {16'd0, desc_prefix_q, 4'd0, desc_ants_q};
      ADDR_DESC2, ADDR_DESC3, ADDR_DESC4, ADDR_DESC5: rd_data = desc_pair;
      ADDR_PUSH_COUNT: rd_data = push_count;
      ADDR_PIVOT_FLOOR: rd_data = {{(DATA_W - PFD_FLOOR_W) {1'b0}}, pivot_floor_q};
      ADDR_PERM_CTRL: rd_data = {27'd0, perm_kind_q, perm_bank_q};
      ADDR_PERM_VALID: rd_data = {ilv_perm_kind, ilv_perm_valid};
      ADDR_TRELLIS_ADDR:
      rd_data = {21'd0, trellis_branch_q, trellis_state_q, 3'd0, trellis_table_q};
      ADDR_TRELLIS_DATA: rd_data = {16'd0, trellis_rdata & TRELLIS_MASK};
      ADDR_CNT_JOBS: rd_data = cnt_jobs;
      ADDR_CNT_CRC_FAIL: rd_data = cnt_crc_fail;
      ADDR_CNT_PIVOT: rd_data = cnt_pivot;
      ADDR_CNT_SAT: rd_data = cnt_sat;
      ADDR_CNT_REFUSED: rd_data = cnt_refused;
      ADDR_CNT_FAILED: rd_data = cnt_failed;
      ADDR_CYCLES_LAST: rd_data = cycles_last;
      ADDR_CYCLES_MAX: rd_data = cycles_max;
      default: rd_err = 1'b1;
    endcase
  end

  // outputs
  assign desc0 = desc0_q;
  assign desc_ants = desc_ants_q;
  assign desc_prefix = desc_prefix_q;
  assign desc_cap = desc_cap_q;
  assign desc_bank = desc_bank_q;
  assign desc_mode = desc_mode_q;
  assign ctl_enable = ctrl_enable_q;
  assign ctl_pivot_floor = pivot_floor_q < FLOOR_MIN ? FLOOR_MIN : pivot_floor_q;
  assign ctl_abort_valid = abort_valid_q;
  assign ctl_abort_all = abort_all_q;
  assign ctl_abort_tag = abort_tag_q;
  assign ctl_rx_timeout = rx_timeout_q;
  assign ctl_proc_timeout = proc_timeout_q;
  assign ctl_perm_cfg_valid = perm_cfg_q;
  assign ctl_perm_bank = perm_bank_q;
  assign ctl_perm_kind = perm_kind_q;
  assign ctl_perm_wr_valid = perm_wr_q;
  assign ctl_perm_waddr = perm_waddr_q;
  assign ctl_perm_wdata = perm_wdata_q;
  assign ctl_perm_commit = perm_commit_q;
  assign ctl_trellis_wr_valid = trellis_wr_q;
  assign ctl_trellis_table = trellis_table_q;
  assign ctl_trellis_state = trellis_state_q;
  assign ctl_trellis_branch = trellis_branch_q;
  assign ctl_trellis_wdata = trellis_wdata_q;

endmodule
