module pfd_ctl (
    clk,
    rst_n,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awaddr,
    s_axi_awprot,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_araddr,
    s_axi_arprot,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rdata,
    s_axi_rresp,
    m_axis_status_tvalid,
    m_axis_status_tready,
    m_axis_status_tdata,
    m_axis_status_tlast,
    irq,
    ctl_enable,
    ctl_pivot_floor,
    ctl_job_valid,
    ctl_job_desc,
    sch_job_take,
    sch_retire_valid,
    sch_retire_code,
    sch_retire_crc,
    sch_retire_iters,
    sch_retire_pivots,
    sch_retire_cycles,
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
    ilv_perm_valid,
    ilv_perm_kind,
    ilv_perm_fail,
    ilv_perm_rebuild,
    ilv_build_bank,
    ctl_trellis_wr_valid,
    ctl_trellis_table,
    ctl_trellis_state,
    ctl_trellis_branch,
    ctl_trellis_wdata,
    dec_trellis_rdata,
    sch_parity_err,
    fft_inv_sat,
    sch_busy_rx,
    sch_busy_proc
);

  `include "pfd_defs.vh"

  localparam integer ADDR_W = PFD_AXIL_ADDR_W;
  localparam integer DATA_W = PFD_AXIL_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer CODE_W = 4;
  localparam integer BANK_W = 4;
  localparam integer CAP_W = 4;
  localparam integer PREFIX_W = 8;
  localparam integer POS_W = 11;
  localparam integer TRELLIS_W = 16;
  localparam integer IRQ_W = 7;
  localparam integer COUNT_W = 5;
  localparam integer PIVOTS_W = 16;

  input wire clk;
  input wire rst_n;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [ADDR_W-1:0] s_axi_awaddr;
  input wire [2:0] s_axi_awprot;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_W-1:0] s_axi_wdata;
  input wire [STRB_W-1:0] s_axi_wstrb;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [ADDR_W-1:0] s_axi_araddr;
  input wire [2:0] s_axi_arprot;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire m_axis_status_tvalid;
  input wire m_axis_status_tready;
  output wire [PFD_STATUS_W-1:0] m_axis_status_tdata;
  output wire m_axis_status_tlast;
  output wire irq;
  output wire ctl_enable;
  output wire [PFD_FLOOR_W-1:0] ctl_pivot_floor;
  output wire ctl_job_valid;
  output wire [PFD_DESC_W-1:0] ctl_job_desc;
  input wire sch_job_take;
  input wire sch_retire_valid;
  input wire [CODE_W-1:0] sch_retire_code;
  input wire [PFD_NU-1:0] sch_retire_crc;
  input wire [4*PFD_NU-1:0] sch_retire_iters;
  input wire [15:0] sch_retire_pivots;
  input wire [31:0] sch_retire_cycles;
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
  input wire [PFD_BANKS-1:0] ilv_perm_valid;
  input wire [PFD_BANKS-1:0] ilv_perm_kind;
  input wire ilv_perm_fail;
  input wire ilv_perm_rebuild;
  input wire [BANK_W-1:0] ilv_build_bank;
  output wire ctl_trellis_wr_valid;
  output wire ctl_trellis_table;
  output wire [3:0] ctl_trellis_state;
  output wire [2:0] ctl_trellis_branch;
  output wire [TRELLIS_W-1:0] ctl_trellis_wdata;
  input wire [2*TRELLIS_W-1:0] dec_trellis_rdata;
  input wire sch_parity_err;
  input wire [1:0] fft_inv_sat;
  input wire sch_busy_rx;
  input wire sch_busy_proc;

  // local reset release, one copy per submodule instance
  localparam integer RST_AXI = 0;
  localparam integer RST_REGS = 1;
  localparam integer RST_DESC = 2;
  localparam integer RST_QUEUE = 3;
  localparam integer RST_EVENTS = 4;
  localparam integer RST_FANOUT = 5;

  wire [RST_FANOUT-1:0] rst_local_n;

  pfd_rst_local #(
      .FANOUT(RST_FANOUT)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(rst_local_n)
  );

  // bus front end
  wire wr_exec;
  wire [ADDR_W-1:0] wr_addr;
  wire [DATA_W-1:0] wr_data;
  wire [STRB_W-1:0] wr_strb;
  wire wr_err;
  wire [ADDR_W-1:0] rd_addr;
  wire [DATA_W-1:0] rd_data;
  wire rd_err;

  // descriptor registers and the job they form
  wire [DATA_W-1:0] desc0;
  wire [PFD_NA-1:0] desc_ants;
  wire [PREFIX_W-1:0] desc_prefix;
  wire [PFD_NU*CAP_W-1:0] desc_cap;
  wire [PFD_NU*BANK_W-1:0] desc_bank;
  wire [PFD_NU-1:0] desc_mode;
  wire push_valid;
  wire [PFD_DESC_W-1:0] push_desc;
  wire [PFD_BANKS-1:0] push_banks;
  wire [1:0] push_tables;

  // write events
  wire push_refused;
  wire table_refused;
  wire abort_write;
  wire irq_status_clear;
  wire irq_enable_write;
  wire cycles_max_clear;

  // queue
  wire [COUNT_W-1:0] queue_count;
  wire queue_empty_after_free;
  wire [PFD_BLOCK_W-1:0] queue_newest_block;
  wire [PFD_BANKS-1:0] busy_banks;
  wire [1:0] busy_tables;
  wire retired_valid;
  wire [3:0] retired_crc_fails;
  wire [PIVOTS_W-1:0] retired_pivots;
  wire record_sent;
  wire [CODE_W-1:0] record_code;

  // interrupt and counters
  wire [IRQ_W-1:0] irq_status;
  wire [IRQ_W-1:0] irq_enable;
  wire [DATA_W-1:0] push_count;
  wire [DATA_W-1:0] cnt_jobs;
  wire [DATA_W-1:0] cnt_crc_fail;
  wire [DATA_W-1:0] cnt_pivot;
  wire [DATA_W-1:0] cnt_sat;
  wire [DATA_W-1:0] cnt_refused;
  wire [DATA_W-1:0] cnt_failed;
  wire [DATA_W-1:0] cycles_last;
  wire [DATA_W-1:0] cycles_max;

  pfd_ctl_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_local_n[RST_AXI]),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .wr_exec      (wr_exec),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_strb      (wr_strb),
      .wr_err       (wr_err),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data),
      .rd_err       (rd_err)
  );

  // register file and write decode
  pfd_ctl_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_local_n[RST_REGS]),
      .wr_exec             (wr_exec),
      .wr_addr             (wr_addr),
      .wr_data             (wr_data),
      .wr_strb             (wr_strb),
      .wr_err              (wr_err),
      .rd_addr             (rd_addr),
      .rd_data             (rd_data),
      .rd_err              (rd_err),
      .desc0               (desc0),
      .desc_ants           (desc_ants),
      .desc_prefix         (desc_prefix),
      .desc_cap            (desc_cap),
      .desc_bank           (desc_bank),
      .desc_mode           (desc_mode),
      .push_valid          (push_valid),
      .push_refused        (push_refused),
      .table_refused       (table_refused),
      .abort_write         (abort_write),
      .irq_status_clear    (irq_status_clear),
      .irq_enable_write    (irq_enable_write),
      .cycles_max_clear    (cycles_max_clear),
      .queue_count         (queue_count),
      .record_sent         (record_sent),
      .busy_banks          (busy_banks),
      .busy_tables         (busy_tables),
      .irq_status          (irq_status),
      .irq_enable          (irq_enable),
      .push_count          (push_count),
      .cnt_jobs            (cnt_jobs),
      .cnt_crc_fail        (cnt_crc_fail),
      .cnt_pivot           (cnt_pivot),
      .cnt_sat             (cnt_sat),
      .cnt_refused         (cnt_refused),
      .cnt_failed          (cnt_failed),
      .cycles_last         (cycles_last),
      .cycles_max          (cycles_max),
      .ctl_enable          (ctl_enable),
      .ctl_pivot_floor     (ctl_pivot_floor),
      .ctl_abort_valid     (ctl_abort_valid),
      .ctl_abort_all       (ctl_abort_all),
      .ctl_abort_tag       (ctl_abort_tag),
      .ctl_rx_timeout      (ctl_rx_timeout),
      .ctl_proc_timeout    (ctl_proc_timeout),
      .ctl_perm_cfg_valid  (ctl_perm_cfg_valid),
      .ctl_perm_bank       (ctl_perm_bank),
      .ctl_perm_kind       (ctl_perm_kind),
      .ctl_perm_wr_valid   (ctl_perm_wr_valid),
      .ctl_perm_waddr      (ctl_perm_waddr),
      .ctl_perm_wdata      (ctl_perm_wdata),
      .ctl_perm_commit     (ctl_perm_commit),
      .ilv_perm_busy       (ilv_perm_busy),
      .ilv_perm_rebuild    (ilv_perm_rebuild),
      .ilv_build_bank      (ilv_build_bank),
      .ilv_perm_valid      (ilv_perm_valid),
      .ilv_perm_kind       (ilv_perm_kind),
      .ctl_trellis_wr_valid(ctl_trellis_wr_valid),
      .ctl_trellis_table   (ctl_trellis_table),
      .ctl_trellis_state   (ctl_trellis_state),
      .ctl_trellis_branch  (ctl_trellis_branch),
      .ctl_trellis_wdata   (ctl_trellis_wdata),
      .dec_trellis_rdata   (dec_trellis_rdata),
      .sch_busy_rx         (sch_busy_rx),
      .sch_busy_proc       (sch_busy_proc)
  );

  // descriptor assembly and validation
  pfd_ctl_desc u_desc (
      .clk                   (clk),
      .rst_n                 (rst_local_n[RST_DESC]),
      .desc0                 (desc0),
      .desc_ants             (desc_ants),
      .desc_prefix           (desc_prefix),
      .desc_cap              (desc_cap),
      .desc_bank             (desc_bank),
      .desc_mode             (desc_mode),
      .ilv_perm_valid        (ilv_perm_valid),
      .ilv_perm_kind         (ilv_perm_kind),
      .queue_empty_after_free(queue_empty_after_free),
      .queue_newest_block    (queue_newest_block),
      .push_desc             (push_desc),
      .push_banks            (push_banks),
      .push_tables           (push_tables)
  );

  // job queue and status records
  pfd_ctl_queue u_queue (
      .clk              (clk),
      .rst_n            (rst_local_n[RST_QUEUE]),
      .push_valid       (push_valid),
      .push_desc        (push_desc),
      .push_banks       (push_banks),
      .push_tables      (push_tables),
      .count            (queue_count),
      .empty_after_free (queue_empty_after_free),
      .newest_block     (queue_newest_block),
      .busy_banks       (busy_banks),
      .busy_tables      (busy_tables),
      .job_valid        (ctl_job_valid),
      .job_desc         (ctl_job_desc),
      .job_take         (sch_job_take),
      .bank_valid       (ilv_perm_valid),
      .retire_valid     (sch_retire_valid),
      .retire_code      (sch_retire_code),
      .retire_crc       (sch_retire_crc),
      .retire_iters     (sch_retire_iters),
      .retire_pivots    (sch_retire_pivots),
      .retire_cycles    (sch_retire_cycles),
      .retired_valid    (retired_valid),
      .retired_crc_fails(retired_crc_fails),
      .retired_pivots   (retired_pivots),
      .abort_valid      (abort_write),
      .abort_all        (wr_data[8]),
      .abort_tag        (wr_data[PFD_TAG_W-1:0]),
      .status_tvalid    (m_axis_status_tvalid),
      .status_tready    (m_axis_status_tready),
      .status_tdata     (m_axis_status_tdata),
      .status_tlast     (m_axis_status_tlast),
      .record_sent      (record_sent),
      .record_code      (record_code)
  );

  // interrupt and counters
  pfd_ctl_events u_events (
      .clk              (clk),
      .rst_n            (rst_local_n[RST_EVENTS]),
      .irq_wdata        (wr_data[IRQ_W-1:0]),
      .irq_status_clear (irq_status_clear),
      .irq_enable_write (irq_enable_write),
      .cycles_max_clear (cycles_max_clear),
      .push_valid       (push_valid),
      .push_refused     (push_refused),
      .table_refused    (table_refused),
      .record_sent      (record_sent),
      .record_code      (record_code),
      .record_cycles    (m_axis_status_tdata),
      .retired_valid    (retired_valid),
      .retired_crc_fails(retired_crc_fails),
      .retired_pivots   (retired_pivots),
      .sch_parity_err   (sch_parity_err),
      .ilv_perm_fail    (ilv_perm_fail),
      .fft_inv_sat      (fft_inv_sat),
      .irq_status       (irq_status),
      .irq_enable       (irq_enable),
      .push_count       (push_count),
      .cnt_jobs         (cnt_jobs),
      .cnt_crc_fail     (cnt_crc_fail),
      .cnt_pivot        (cnt_pivot),
      .cnt_sat          (cnt_sat),
      .cnt_refused      (cnt_refused),
      .cnt_failed       (cnt_failed),
      .cycles_last      (cycles_last),
      .cycles_max       (cycles_max),
      .irq              (irq)
  );

endmodule
