module pfd_ctl_events (
    clk,
    rst_n,
    irq_wdata,
    irq_status_clear,
    irq_enable_write,
    push_valid,
    push_refused,
    table_refused,
    record_sent,
    retired_valid,
    retired_crc_fails,
    retired_pivots,
    sch_parity_err,
    ilv_perm_fail,
    fft_inv_sat,
    irq_status,
    irq_enable,
    push_count,
    cnt_jobs,
    cnt_crc_fail,
    cnt_pivot,
    cnt_sat,
    irq
);

  `include "pfd_defs.vh"

  localparam integer DATA_W = PFD_AXIL_DATA_W;
  localparam integer IRQ_W = 6;
  localparam integer PIVOTS_W = 16;

  // interrupt bits
  localparam integer IRQ_RECORD = 0;
  localparam integer IRQ_PUSH_REFUSED = 1;
  localparam integer IRQ_TABLE_REFUSED = 2;
  localparam integer IRQ_PARITY = 3;
  localparam integer IRQ_PIVOT = 4;
  localparam integer IRQ_TABLE_CHECK = 5;

  input wire clk;
  input wire rst_n;
  input wire [IRQ_W-1:0] irq_wdata;
  input wire irq_status_clear;
  input wire irq_enable_write;
  input wire push_valid;
  input wire push_refused;
  input wire table_refused;
  input wire record_sent;
  input wire retired_valid;
  input wire [3:0] retired_crc_fails;
  input wire [PIVOTS_W-1:0] retired_pivots;
  input wire sch_parity_err;
  input wire ilv_perm_fail;
  input wire [1:0] fft_inv_sat;
  output wire [IRQ_W-1:0] irq_status;
  output wire [IRQ_W-1:0] irq_enable;
  output wire [DATA_W-1:0] push_count;
  output wire [DATA_W-1:0] cnt_jobs;
  output wire [DATA_W-1:0] cnt_crc_fail;
  output wire [DATA_W-1:0] cnt_pivot;
  output wire [DATA_W-1:0] cnt_sat;
  output wire irq;

  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg [DATA_W-1:0] push_count_q;
  reg [DATA_W-1:0] cnt_jobs_q;
  reg [DATA_W-1:0] cnt_crc_fail_q;
  reg [DATA_W-1:0] cnt_pivot_q;
  reg [DATA_W-1:0] cnt_sat_q;

  // interrupt status, a new event wins over a clear in the same cycle
  wire [IRQ_W-1:0] irq_events;
  assign irq_events[IRQ_RECORD] = record_sent;
  assign irq_events[IRQ_PUSH_REFUSED] = push_refused;
  assign irq_events[IRQ_TABLE_REFUSED] = table_refused;
  assign irq_events[IRQ_PARITY] = sch_parity_err;
  assign irq_events[IRQ_PIVOT] = retired_valid && retired_pivots != 16'd0;
  assign irq_events[IRQ_TABLE_CHECK] = ilv_perm_fail;

  wire [IRQ_W-1:0] irq_clear = irq_status_clear ? irq_wdata : {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      if (irq_enable_write) begin
        irq_enable_q <= irq_wdata;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // counters, modulo 2^32
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q   <= {DATA_W{1'b0}};
      cnt_jobs_q     <= {DATA_W{1'b0}};
      cnt_crc_fail_q <= {DATA_W{1'b0}};
      cnt_pivot_q    <= {DATA_W{1'b0}};
      cnt_sat_q      <= {DATA_W{1'b0}};
    end else begin
      if (push_valid) begin
        push_count_q <= push_count_q + 1'b1;
      end
      if (record_sent) begin
        cnt_jobs_q <= cnt_jobs_q + 1'b1;
      end
      if (retired_valid) begin
        cnt_crc_fail_q <= cnt_crc_fail_q + {{(DATA_W - 4) {1'b0}}, retired_crc_fails};
        cnt_pivot_q    <= cnt_pivot_q + {{(DATA_W - 16) {1'b0}}, retired_pivots};
      end
      cnt_sat_q <= cnt_sat_q + {{(DATA_W - 1) {1'b0}}, fft_inv_sat[0]}
          + {{(DATA_W - 1) {1'b0}}, fft_inv_sat[1]};
    end
  end

  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;
  assign push_count = push_count_q;
  assign cnt_jobs = cnt_jobs_q;
  assign cnt_crc_fail = cnt_crc_fail_q;
  assign cnt_pivot = cnt_pivot_q;
  assign cnt_sat = cnt_sat_q;

endmodule
