module pfd_ctl_events (
    clk,
    rst_n,
    irq_wdata,
    irq_status_clear,
    irq_enable_write,
    cycles_max_clear,
    push_valid,
    push_refused,
    table_refused,
    record_sent,
    record_code,
    record_cycles,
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
    cnt_refused,
    cnt_failed,
    cycles_last,
    cycles_max,
    irq
);

  `include "pfd_defs.vh"

  localparam integer DATA_W = PFD_AXIL_DATA_W;
  localparam integer IRQ_W = 7;
  localparam integer PIVOTS_W = 16;
  localparam integer CODE_W = 4;
  localparam [CODE_W-1:0] CODE_OK = PFD_ST_OK[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_CRC = PFD_ST_CRC[CODE_W-1:0];

  // interrupt bits
  localparam integer IRQ_RECORD = 0;
  localparam integer IRQ_PUSH_REFUSED = 1;
  localparam integer IRQ_TABLE_REFUSED = 2;
  localparam integer IRQ_PARITY = 3;
  localparam integer IRQ_PIVOT = 4;
  localparam integer IRQ_TABLE_CHECK = 5;
  localparam integer IRQ_JOB_FAILED = 6;

  input wire clk;
  input wire rst_n;
  input wire [IRQ_W-1:0] irq_wdata;
  input wire irq_status_clear;
  input wire irq_enable_write;
  input wire cycles_max_clear;
  input wire push_valid;
  input wire push_refused;
  input wire table_refused;
  input wire record_sent;
  input wire [CODE_W-1:0] record_code;
  input wire [DATA_W-1:0] record_cycles;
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
  output wire [DATA_W-1:0] cnt_refused;
  output wire [DATA_W-1:0] cnt_failed;
  output wire [DATA_W-1:0] cycles_last;
  output wire [DATA_W-1:0] cycles_max;
  output wire irq;

  reg [IRQ_W-1:0] irq_status_q;
  reg irq_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg [DATA_W-1:0] push_count_q;
  reg [DATA_W-1:0] cnt_jobs_q;
  reg [DATA_W-1:0] cnt_crc_fail_q;
  reg [DATA_W-1:0] cnt_pivot_q;
  reg [DATA_W-1:0] cnt_sat_q;
  reg [DATA_W-1:0] cnt_refused_q;
  reg [DATA_W-1:0] cnt_failed_q;
  reg [DATA_W-1:0] cycles_last_q;
  reg [DATA_W-1:0] cycles_max_q;

  // a record whose job did not complete decoding
  wire record_failed = record_sent && record_code != CODE_OK && record_code != CODE_CRC;

  // interrupt status, a new event wins over a clear in the same cycle
  wire [IRQ_W-1:0] irq_events;
  assign irq_events[IRQ_RECORD] = record_sent;
  assign irq_events[IRQ_PUSH_REFUSED] = push_refused;
  assign irq_events[IRQ_TABLE_REFUSED] = table_refused;
  assign irq_events[IRQ_PARITY] = sch_parity_err;
  assign irq_events[IRQ_PIVOT] = retired_valid && retired_pivots != 16'd0;
  assign irq_events[IRQ_TABLE_CHECK] = ilv_perm_fail;
  assign irq_events[IRQ_JOB_FAILED] = record_failed;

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

  // a flop drives the port, so that an event and an enable change on one edge make no runt pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // counters, modulo 2^32
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q   <= {DATA_W{1'b0}};
      cnt_jobs_q     <= {DATA_W{1'b0}};
      cnt_crc_fail_q <= {DATA_W{1'b0}};
      cnt_pivot_q    <= {DATA_W{1'b0}};
      cnt_sat_q      <= {DATA_W{1'b0}};
      cnt_refused_q  <= {DATA_W{1'b0}};
      cnt_failed_q   <= {DATA_W{1'b0}};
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
      if (push_refused) begin
        cnt_refused_q <= cnt_refused_q + 1'b1;
      end
      if (record_failed) begin
        cnt_failed_q <= cnt_failed_q + 1'b1;
      end
    end
  end

  // cycles of the jobs, from word 3 of each record as it leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_last_q <= {DATA_W{1'b0}};
      cycles_max_q  <= {DATA_W{1'b0}};
    end else begin
      if (record_sent) begin
        cycles_last_q <= record_cycles;
      end
      // a record leaving in the cycle of a clear counts after the clear
      if (cycles_max_clear) begin
        cycles_max_q <= record_sent ? record_cycles : {DATA_W{1'b0}};
      end else if (record_sent && record_cycles > cycles_max_q) begin
        cycles_max_q <= record_cycles;
      end
    end
  end

  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;
  assign push_count = push_count_q;
  assign cnt_jobs = cnt_jobs_q;
  assign cnt_crc_fail = cnt_crc_fail_q;
  assign cnt_pivot = cnt_pivot_q;
  assign cnt_sat = cnt_sat_q;
  assign cnt_refused = cnt_refused_q;
  assign cnt_failed = cnt_failed_q;
  assign cycles_last = cycles_last_q;
  assign cycles_max = cycles_max_q;

endmodule
