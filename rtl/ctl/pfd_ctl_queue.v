module pfd_ctl_queue (
    clk,
    rst_n,
    push_valid,
    push_desc,
    push_banks,
    push_tables,
    count,
    empty_after_free,
    newest_block,
    busy_banks,
    busy_tables,
    job_valid,
    job_desc,
    job_take,
    bank_valid,
    retire_valid,
    retire_code,
    retire_crc,
    retire_iters,
    retire_pivots,
    retire_cycles,
    retired_valid,
    retired_crc_fails,
    retired_pivots,
    abort_valid,
    abort_all,
    abort_tag,
    status_tvalid,
    status_tready,
    status_tdata,
    status_tlast,
    record_sent,
    record_code
);

  `include "pfd_defs.vh"

  localparam integer DEPTH = PFD_QUEUE_DEPTH;
  localparam integer PTR_W = 4;
  localparam integer COUNT_W = PTR_W + 1;
  localparam integer LAP_W = PTR_W + 1;
  localparam integer CODE_W = 4;
  localparam integer ITERS_W = 4 * PFD_NU;
  localparam integer PIVOTS_W = 16;
  localparam integer CYCLES_W = 32;
  localparam integer RECORD_W = PFD_STATUS_BEATS * PFD_STATUS_W;
  localparam [CODE_W-1:0] CODE_OK = PFD_ST_OK[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_CRC = PFD_ST_CRC[CODE_W-1:0];
  localparam [CODE_W-1:0] CODE_ABORTED = PFD_ST_ABORTED[CODE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [PFD_DESC_W-1:0] push_desc;
  input wire [PFD_BANKS-1:0] push_banks;
  input wire [1:0] push_tables;
  output wire [COUNT_W-1:0] count;
  output wire empty_after_free;
  output wire [PFD_BLOCK_W-1:0] newest_block;
  output reg [PFD_BANKS-1:0] busy_banks;
  output reg [1:0] busy_tables;
  output wire job_valid;
  output wire [PFD_DESC_W-1:0] job_desc;
  input wire job_take;
  input wire [PFD_BANKS-1:0] bank_valid;
  input wire retire_valid;
  input wire [CODE_W-1:0] retire_code;
  input wire [PFD_NU-1:0] retire_crc;
  input wire [ITERS_W-1:0] retire_iters;
  input wire [PIVOTS_W-1:0] retire_pivots;
  input wire [CYCLES_W-1:0] retire_cycles;
  output wire retired_valid;
  output wire [3:0] retired_crc_fails;
  output wire [PIVOTS_W-1:0] retired_pivots;
  input wire abort_valid;
  input wire abort_all;
  input wire [PFD_TAG_W-1:0] abort_tag;
  output wire status_tvalid;
  input wire status_tready;
  output wire [PFD_STATUS_W-1:0] status_tdata;
  output wire status_tlast;
  output wire record_sent;
  output wire [CODE_W-1:0] record_code;

  function [3:0] popcount8;
    input [7:0] bits;
    integer i;
    begin
      popcount8 = 4'd0;
      for (i = 0; i < 8; i = i + 1) begin
        popcount8 = popcount8 + {3'd0, bits[i]};
      end
    end
  endfunction

  // entries
  reg [DEPTH-1:0] entry_valid_q;
  reg [DEPTH-1:0] entry_taken_q;
  reg [DEPTH-1:0] entry_retired_q;
  reg [PFD_DESC_W-1:0] entry_desc_q[0:DEPTH-1];
  reg [PFD_BANKS-1:0] entry_banks_q[0:DEPTH-1];
  reg [1:0] entry_tables_q[0:DEPTH-1];
  reg [CODE_W-1:0] entry_code_q[0:DEPTH-1];
  reg [PFD_NU-1:0] entry_crc_q[0:DEPTH-1];
  reg [ITERS_W-1:0] entry_iters_q[0:DEPTH-1];
  reg [PIVOTS_W-1:0] entry_pivots_q[0:DEPTH-1];
  reg [CYCLES_W-1:0] entry_cycles_q[0:DEPTH-1];

  // pointers carry a lap bit, so a take pointer that has passed every job of a full queue is
  // told apart from one that has passed none
  reg [LAP_W-1:0] head_q;
  reg [LAP_W-1:0] tail_q;
  reg [LAP_W-1:0] take_ptr_q;
  reg [PFD_BLOCK_W-1:0] newest_block_q;

  wire [PTR_W-1:0] head_index = head_q[PTR_W-1:0];
  wire [PTR_W-1:0] tail_index = tail_q[PTR_W-1:0];
  wire [PTR_W-1:0] take_index = take_ptr_q[PTR_W-1:0];
  wire [COUNT_W-1:0] count_now = tail_q - head_q;

  // order of the jobs taken by pfd_sch, so a retirement finds its entry
  reg [PTR_W-1:0] taken_ring_q[0:DEPTH-1];
  reg [PTR_W-1:0] ring_write_q;
  reg [PTR_W-1:0] ring_read_q;

  // registered retirement
  reg retire_q;
  reg [CODE_W-1:0] retire_code_q;
  reg [PFD_NU-1:0] retire_crc_q;
  reg [ITERS_W-1:0] retire_iters_q;
  reg [PIVOTS_W-1:0] retire_pivots_q;
  reg [CYCLES_W-1:0] retire_cycles_q;
  reg retired_q;
  reg [3:0] retired_crc_fails_q;
  reg [PIVOTS_W-1:0] retired_pivots_q;

  // record output
  reg record_valid_q;
  reg [RECORD_W-1:0] record_q;
  reg [1:0] record_beat_q;
  reg [CODE_W-1:0] record_code_q;

  wire [PTR_W-1:0] retire_index = taken_ring_q[ring_read_q];
  wire [PFD_NU-1:0] retire_users = entry_desc_q[retire_index][PFD_D_USERS+:PFD_NU];
  wire retire_decoded = retire_code_q == CODE_OK || retire_code_q == CODE_CRC;

  wire record_last = record_valid_q && status_tready && record_beat_q == 2'd3;
  wire head_ready = entry_valid_q[head_index] && entry_retired_q[head_index];
  wire record_load = !record_valid_q && head_ready;

  // every job before the take pointer was taken or aborted, so the first live entry from it is the
  // oldest job to offer. It is found in the cycle, because a port with no job discards a start
  // beat while ctl_job_valid is low.
  wire [DEPTH-1:0] entry_live = entry_valid_q & ~entry_taken_q & ~entry_retired_q;
  reg [DEPTH-1:0] live_rotated;
  reg [PTR_W-1:0] live_offset;
  integer r;
  always @* begin
    for (r = 0; r < DEPTH; r = r + 1) begin
      live_rotated[r] = entry_live[take_index+r[PTR_W-1:0]];
    end
    live_offset = {PTR_W{1'b0}};
    for (r = DEPTH - 1; r >= 0; r = r - 1) begin
      if (live_rotated[r]) begin
        live_offset = r[PTR_W-1:0];
      end
    end
  end

  wire job_found = |entry_live;
  wire [LAP_W-1:0] job_ptr = take_ptr_q + {1'b0, live_offset};
  wire [PTR_W-1:0] job_index = job_ptr[PTR_W-1:0];
  wire take_now = job_take && job_found;

  // presentation, with banks damaged since the push marking the job INVALID
  wire [PFD_DESC_W-1:0] take_desc = entry_desc_q[job_index];
  wire bank_lost = |(entry_banks_q[job_index] & ~bank_valid);

  assign job_valid = job_found;
  assign job_desc  = {take_desc[PFD_D_INVALID] | bank_lost, take_desc[PFD_D_INVALID-1:0]};

  // banks and trellis tables named by the queue, not counting an entry leaving now
  integer b;
  always @* begin
    busy_banks  = {PFD_BANKS{1'b0}};
    busy_tables = 2'b00;
    for (b = 0; b < DEPTH; b = b + 1) begin
      if (entry_valid_q[b] && !(record_last && head_index == b[PTR_W-1:0])) begin
        busy_banks  = busy_banks | entry_banks_q[b];
        busy_tables = busy_tables | entry_tables_q[b];
      end
    end
  end

  // pointers and entry state
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= {DEPTH{1'b0}};
      entry_taken_q   <= {DEPTH{1'b0}};
      entry_retired_q <= {DEPTH{1'b0}};
      head_q          <= {LAP_W{1'b0}};
      tail_q          <= {LAP_W{1'b0}};
      take_ptr_q      <= {LAP_W{1'b0}};
      newest_block_q  <= {PFD_BLOCK_W{1'b0}};
    end else begin
      // abort of jobs that pfd_sch has not taken; INVALID ones keep their code
      if (abort_valid) begin
        for (e = 0; e < DEPTH; e = e + 1) begin
          if (entry_valid_q[e] && !entry_taken_q[e] && !entry_retired_q[e]
              && !entry_desc_q[e][PFD_D_INVALID]
              && !(take_now && job_index == e[PTR_W-1:0])
              && (abort_all || entry_desc_q[e][PFD_D_TAG+:PFD_TAG_W] == abort_tag)) begin
            entry_retired_q[e] <= 1'b1;
          end
        end
      end

      if (retire_q) begin
        entry_retired_q[retire_index] <= 1'b1;
      end

      // the pointer passes aborted entries with the pick, and stops at the tail with no live job
      if (take_now) begin
        entry_taken_q[job_index] <= 1'b1;
        take_ptr_q <= job_ptr + 1'b1;
      end else if (job_found) begin
        take_ptr_q <= job_ptr;
      end else begin
        take_ptr_q <= tail_q;
      end

      // the leaving entry is freed before a push may reuse it
      if (record_last) begin
        entry_valid_q[head_index] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (push_valid) begin
        entry_valid_q[tail_index]   <= 1'b1;
        entry_taken_q[tail_index]   <= 1'b0;
        entry_retired_q[tail_index] <= 1'b0;
        tail_q                      <= tail_q + 1'b1;
        newest_block_q              <= push_desc[PFD_D_BLOCK+:PFD_BLOCK_W];
      end
    end
  end

  // entry contents
  always @(posedge clk) begin
    if (abort_valid) begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (entry_valid_q[e] && !entry_taken_q[e] && !entry_retired_q[e]
            && !entry_desc_q[e][PFD_D_INVALID]
            && !(take_now && job_index == e[PTR_W-1:0])
            && (abort_all || entry_desc_q[e][PFD_D_TAG+:PFD_TAG_W] == abort_tag)) begin
          entry_code_q[e]   <= CODE_ABORTED;
          entry_crc_q[e]    <= {PFD_NU{1'b0}};
          entry_iters_q[e]  <= {ITERS_W{1'b0}};
          entry_pivots_q[e] <= {PIVOTS_W{1'b0}};
          entry_cycles_q[e] <= {CYCLES_W{1'b0}};
        end
      end
    end
    if (retire_q) begin
      entry_code_q[retire_index]   <= retire_code_q;
      entry_crc_q[retire_index]    <= retire_crc_q;
      entry_iters_q[retire_index]  <= retire_iters_q;
      entry_pivots_q[retire_index] <= retire_pivots_q;
      entry_cycles_q[retire_index] <= retire_cycles_q;
    end
    if (push_valid) begin
      entry_desc_q[tail_index]   <= push_desc;
      entry_banks_q[tail_index]  <= push_banks;
      entry_tables_q[tail_index] <= push_tables;
    end
  end

  // retirement ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= {PTR_W{1'b0}};
      ring_read_q  <= {PTR_W{1'b0}};
    end else begin
      if (take_now) begin
        ring_write_q <= ring_write_q + 1'b1;
      end
      if (retire_q) begin
        ring_read_q <= ring_read_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_now) begin
      taken_ring_q[ring_write_q] <= job_index;
    end
  end

  // retirement fields, one cycle behind the pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q            <= 1'b0;
      retired_q           <= 1'b0;
      retired_crc_fails_q <= 4'd0;
      retired_pivots_q    <= {PIVOTS_W{1'b0}};
    end else begin
      retire_q            <= retire_valid;
      retired_q           <= retire_q;
      retired_crc_fails_q <= retire_decoded ? popcount8(retire_users & ~retire_crc_q) : 4'd0;
      retired_pivots_q    <= retire_pivots_q;
    end
  end

  always @(posedge clk) begin
    if (retire_valid) begin
      retire_code_q   <= retire_code;
      retire_crc_q    <= retire_crc;
      retire_iters_q  <= retire_iters;
      retire_pivots_q <= retire_pivots;
      retire_cycles_q <= retire_cycles;
    end
  end

  // status record
  wire [PFD_TAG_W-1:0] head_tag = entry_desc_q[head_index][PFD_D_TAG+:PFD_TAG_W];
  wire [PFD_BLOCK_W-1:0] head_block = entry_desc_q[head_index][PFD_D_BLOCK+:PFD_BLOCK_W];
  wire [PFD_NU-1:0] head_users = entry_desc_q[head_index][PFD_D_USERS+:PFD_NU];
  wire [RECORD_W-1:0] head_record = {
    entry_cycles_q[head_index],
    entry_iters_q[head_index],
    entry_pivots_q[head_index],
    entry_crc_q[head_index],
    head_users,
    head_block,
    4'd0,
    entry_code_q[head_index],
    head_tag
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_beat_q  <= 2'd0;
      record_q       <= {RECORD_W{1'b0}};
      record_code_q  <= {CODE_W{1'b0}};
    end else if (record_load) begin
      record_valid_q <= 1'b1;
      record_beat_q  <= 2'd0;
      record_q       <= head_record;
      record_code_q  <= entry_code_q[head_index];
    end else if (record_valid_q && status_tready) begin
      record_beat_q <= record_beat_q + 1'b1;
      record_q      <= {{PFD_STATUS_W{1'b0}}, record_q[RECORD_W-1:PFD_STATUS_W]};
      if (record_beat_q == 2'd3) begin
        record_valid_q <= 1'b0;
      end
    end
  end

  assign status_tvalid = record_valid_q;
  assign status_tdata = record_q[PFD_STATUS_W-1:0];
  assign status_tlast = record_beat_q == 2'd3;
  assign record_sent = record_last;
  assign record_code = record_code_q;

  assign count = count_now;
  assign empty_after_free  = count_now == {COUNT_W{1'b0}}
      || (count_now == {{(COUNT_W - 1) {1'b0}}, 1'b1} && record_last);
  assign newest_block = newest_block_q;
  assign retired_valid = retired_q;
  assign retired_crc_fails = retired_crc_fails_q;
  assign retired_pivots = retired_pivots_q;

endmodule
