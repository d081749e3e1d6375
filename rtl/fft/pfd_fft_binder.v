module pfd_fft_binder (
    clk,
    rst_n,
    bind_valid,
    bind_slot,
    bind_block,
    bind_mask,
    bind_prefix,
    release_valid,
    release_slot,
    stop_valid,
    stop_slot,
    done,
    done_code,
    done_peak,
    done_age,
    capture_beat,
    start_wait,
    job_valid,
    job_block,
    job_prefix,
    job_slot,
    job_slot_free,
    job_stop,
    rx_done,
    rx_slot,
    rx_code,
    rx_shift,
    rx_age,
    rx_captured,
    rx_beat
);

  `include "pfd_defs.vh"

  localparam integer PORTS = PFD_NA;
  localparam integer PREFIX_W = 8;
  localparam integer PEAK_W = PFD_SAMPLE_W;
  localparam integer CODE_W = 2;
  localparam integer STATUS_W = 4;
  localparam integer IN_SHIFT_W = 4;
  localparam integer JOBS = 2;
  localparam integer SLOTS = 2;
  localparam integer AGE_W = 32;
  localparam [CODE_W-1:0] CODE_MALFORMED = 2'd1;
  localparam [CODE_W-1:0] CODE_MISSING = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire bind_valid;
  input wire bind_slot;
  input wire [PFD_BLOCK_W-1:0] bind_block;
  input wire [PORTS-1:0] bind_mask;
  input wire [PREFIX_W-1:0] bind_prefix;
  input wire release_valid;
  input wire release_slot;
  input wire stop_valid;
  input wire stop_slot;
  input wire [PORTS-1:0] done;
  input wire [PORTS*CODE_W-1:0] done_code;
  input wire [PORTS*PEAK_W-1:0] done_peak;
  input wire [PORTS*AGE_W-1:0] done_age;
  input wire [PORTS-1:0] capture_beat;
  input wire [PORTS-1:0] start_wait;
  output wire [PORTS-1:0] job_valid;
  output wire [PORTS*PFD_BLOCK_W-1:0] job_block;
  output wire [PORTS*PREFIX_W-1:0] job_prefix;
  output wire [PORTS-1:0] job_slot;
  output wire [PORTS-1:0] job_slot_free;
  output wire [PORTS-1:0] job_stop;
  output reg rx_done;
  output reg rx_slot;
  output reg [STATUS_W-1:0] rx_code;
  output reg [IN_SHIFT_W-1:0] rx_shift;
  output reg [AGE_W-1:0] rx_age;
  output reg rx_captured;
  output reg [SLOTS-1:0] rx_beat;

  function [AGE_W-1:0] older;
    input [AGE_W-1:0] age;
    begin
      older = (&age) ? age : age + 1'b1;
    end
  endfunction

  // announced jobs, oldest at the head
  reg  [        JOBS-1:0] entry_valid;
  reg  [        JOBS-1:0] entry_slot;
  reg  [ PFD_BLOCK_W-1:0] entry_block    [0:JOBS-1];
  reg  [    PREFIX_W-1:0] entry_prefix   [0:JOBS-1];
  reg  [       PORTS-1:0] entry_finished [0:JOBS-1];
  reg  [       PORTS-1:0] entry_malformed[0:JOBS-1];
  reg  [       PORTS-1:0] entry_missing  [0:JOBS-1];
  reg  [PORTS*PEAK_W-1:0] entry_peak     [0:JOBS-1];
  reg  [       AGE_W-1:0] entry_age      [0:JOBS-1];
  reg  [        JOBS-1:0] entry_captured;
  reg                     head;
  reg                     tail;
  reg  [             1:0] slot_pending   [     0:1];

  wire                    second;
  wire                    head_complete;

  assign second        = !head;
  assign head_complete = entry_valid[head] && (entry_finished[head] == {PORTS{1'b1}});

  // a stop names a job by its slot, which no other unreported job holds
  wire            stop_live;
  wire [JOBS-1:0] stop_entry;
  wire            stop_bind;

  // a stop in the report cycle of its slot's job is dropped, so that it can never reach a job
  // announced on that slot in the same cycle or one taken into the list before the report
  assign stop_live     = stop_valid && !(rx_done && (rx_slot == stop_slot));
  assign stop_entry[0] = stop_live && entry_valid[0] && (entry_slot[0] == stop_slot);
  assign stop_entry[1] = stop_live && entry_valid[1] && (entry_slot[1] == stop_slot);
  assign stop_bind     = stop_live && bind_valid && (bind_slot == stop_slot);

  // each port serves the oldest job it has not finished
  wire [PORTS-1:0] serve_head;
  wire [PORTS-1:0] serve_second;
  wire [PORTS-1:0] port_beat;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire entry;
      wire entry_slot_value;
      wire slot_shared;

      assign serve_head[port] = entry_valid[head] && !entry_finished[head][port];
      assign serve_second[port] = !serve_head[port] && entry_valid[second] &&
          !entry_finished[second][port];
      assign entry = serve_head[port] ? head : second;
      assign entry_slot_value = entry_slot[entry];

      // a job behind another one on the same slot waits for it
      assign slot_shared = serve_second[port] && entry_valid[head] &&
          (entry_slot[head] == entry_slot[second]);

      assign job_valid[port] = serve_head[port] || serve_second[port];
      assign job_block[port*PFD_BLOCK_W+:PFD_BLOCK_W] = entry_block[entry];
      assign job_prefix[port*PREFIX_W+:PREFIX_W] = entry_prefix[entry];
      assign job_slot[port] = entry_slot_value;
      assign job_slot_free[port] = (slot_pending[entry_slot_value] == 2'd0) && !slot_shared;
      assign job_stop[port] = job_valid[port] && stop_entry[entry];
      assign port_beat[port] = job_valid[port] && (capture_beat[port] || start_wait[port]);
    end
  endgenerate

  // list update
  integer index;
  integer port_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {JOBS{1'b0}};
      entry_slot  <= {JOBS{1'b0}};
      head        <= 1'b0;
      tail        <= 1'b0;
      for (index = 0; index < JOBS; index = index + 1) begin
        entry_block[index]     <= {PFD_BLOCK_W{1'b0}};
        entry_prefix[index]    <= {PREFIX_W{1'b0}};
        entry_finished[index]  <= {PORTS{1'b0}};
        entry_malformed[index] <= {PORTS{1'b0}};
        entry_missing[index]   <= {PORTS{1'b0}};
        entry_peak[index]      <= {(PORTS * PEAK_W) {1'b0}};
      end
    end else begin
      for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
        if (done[port_index]) begin
          if (serve_head[port_index]) begin
            entry_finished[head][port_index] <= 1'b1;
            entry_malformed[head][port_index] <=
                (done_code[port_index*CODE_W+:CODE_W] == CODE_MALFORMED);
            entry_missing[head][port_index] <=
                (done_code[port_index*CODE_W+:CODE_W] == CODE_MISSING);
            entry_peak[head][port_index*PEAK_W+:PEAK_W] <= done_peak[port_index*PEAK_W+:PEAK_W];
          end else begin
            entry_finished[second][port_index] <= 1'b1;
            entry_malformed[second][port_index] <=
                (done_code[port_index*CODE_W+:CODE_W] == CODE_MALFORMED);
            entry_missing[second][port_index] <=
                (done_code[port_index*CODE_W+:CODE_W] == CODE_MISSING);
            entry_peak[second][port_index*PEAK_W+:PEAK_W] <= done_peak[port_index*PEAK_W+:PEAK_W];
          end
        end
      end
      // every port finishes a stopped job
      for (index = 0; index < JOBS; index = index + 1) begin
        if (stop_entry[index]) begin
          entry_finished[index] <= {PORTS{1'b1}};
        end
      end
      if (head_complete) begin
        entry_valid[head] <= 1'b0;
        head <= !head;
      end
      // ports that the job does not use finish at once
      if (bind_valid) begin
        entry_valid[tail]     <= 1'b1;
        entry_slot[tail]      <= bind_slot;
        entry_block[tail]     <= bind_block;
        entry_prefix[tail]    <= bind_prefix;
        entry_finished[tail]  <= stop_bind ? {PORTS{1'b1}} : ~bind_mask;
        entry_malformed[tail] <= {PORTS{1'b0}};
        entry_missing[tail]   <= {PORTS{1'b0}};
        entry_peak[tail]      <= {(PORTS * PEAK_W) {1'b0}};
        tail                  <= !tail;
      end
    end
  end

  // age of each job's latest last beat over the antennas that captured a block for it
  wire [AGE_W-1:0] age_next      [0:JOBS-1];
  wire [ JOBS-1:0] captured_next;

  genvar job;
  generate
    for (job = 0; job < JOBS; job = job + 1) begin : g_age
      wire [PORTS-1:0] report;

      for (port = 0; port < PORTS; port = port + 1) begin : g_report
        assign report[port] = done[port] && (serve_head[port] == (head == job)) &&
            (done_code[port*CODE_W+:CODE_W] != CODE_MISSING);
      end

      pfd_age_min #(
          .COUNT(PORTS + 1),
          .AGE_W(AGE_W)
      ) u_age_min (
          .valid   ({entry_captured[job], report}),
          .age     ({entry_age[job], done_age}),
          .any     (captured_next[job]),
          .next_age(age_next[job])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_age[0]   <= {AGE_W{1'b0}};
      entry_age[1]   <= {AGE_W{1'b0}};
      entry_captured <= {JOBS{1'b0}};
    end else begin
      for (index = 0; index < JOBS; index = index + 1) begin
        entry_age[index] <= age_next[index];
      end
      entry_captured <= captured_next;
      if (bind_valid) begin
        entry_captured[tail] <= 1'b0;
      end
    end
  end

  // slots hold a reported job until pfd_sch releases them
  wire pop_slot = entry_slot[head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pending[0] <= 2'd0;
      slot_pending[1] <= 2'd0;
    end else begin
      for (index = 0; index < 2; index = index + 1) begin
        slot_pending[index] <= slot_pending[index]
            + {1'b0, head_complete && (pop_slot == index[0])}
            - {1'b0, release_valid && (release_slot == index[0])};
      end
    end
  end

  // beats by the slot of the job served, two cycles late, so three after the port's handshake
  reg     [SLOTS-1:0] slot_beat;
  reg     [SLOTS-1:0] slot_beat_s1;
  integer             slot_index;

  always @* begin
    slot_beat = {SLOTS{1'b0}};
    for (port_index = 0; port_index < PORTS; port_index = port_index + 1) begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        if (port_beat[port_index] && (job_slot[port_index] == slot_index[0])) begin
          slot_beat[slot_index] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_beat_s1 <= {SLOTS{1'b0}};
      rx_beat      <= {SLOTS{1'b0}};
    end else begin
      slot_beat_s1 <= slot_beat;
      rx_beat      <= slot_beat_s1;
    end
  end

  // report: worst code, then the input shift from the largest peak
  reg                     report_valid;
  reg                     report_slot;
  reg                     report_malformed;
  reg                     report_missing;
  reg  [PORTS*PEAK_W-1:0] report_peaks;
  reg  [       AGE_W-1:0] report_age;
  reg                     report_captured;
  reg  [       AGE_W-1:0] peak_age;
  reg                     peak_captured;
  reg                     peak_valid;
  reg                     peak_slot;
  reg  [    STATUS_W-1:0] peak_code;
  reg  [      PEAK_W-1:0] peak_max;

  wire [      PEAK_W-1:0] pair_max_0;
  wire [      PEAK_W-1:0] pair_max_1;

  assign pair_max_0 = (report_peaks[0*PEAK_W+:PEAK_W] > report_peaks[1*PEAK_W+:PEAK_W]) ?
      report_peaks[0*PEAK_W+:PEAK_W] : report_peaks[1*PEAK_W+:PEAK_W];
  assign pair_max_1 = (report_peaks[2*PEAK_W+:PEAK_W] > report_peaks[3*PEAK_W+:PEAK_W]) ?
      report_peaks[2*PEAK_W+:PEAK_W] : report_peaks[3*PEAK_W+:PEAK_W];

  // s = 15 - bitlen(P) for 1 <= P <= 32767, else 0
  reg [IN_SHIFT_W-1:0] shift_of_peak;
  integer bit_index;

  always @* begin
    shift_of_peak = {IN_SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < PEAK_W - 1; bit_index = bit_index + 1) begin
      if (peak_max[bit_index]) begin
        shift_of_peak = 4'd14 - bit_index[IN_SHIFT_W-1:0];
      end
    end
    if (peak_max[PEAK_W-1]) begin
      shift_of_peak = {IN_SHIFT_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid     <= 1'b0;
      report_slot      <= 1'b0;
      report_malformed <= 1'b0;
      report_missing   <= 1'b0;
      report_peaks     <= {(PORTS * PEAK_W) {1'b0}};
      peak_valid       <= 1'b0;
      peak_slot        <= 1'b0;
      peak_code        <= {STATUS_W{1'b0}};
      peak_max         <= {PEAK_W{1'b0}};
      rx_done          <= 1'b0;
      rx_slot          <= 1'b0;
      rx_code          <= {STATUS_W{1'b0}};
      rx_shift         <= {IN_SHIFT_W{1'b0}};
      report_age       <= {AGE_W{1'b0}};
      report_captured  <= 1'b0;
      peak_age         <= {AGE_W{1'b0}};
      peak_captured    <= 1'b0;
      rx_age           <= {AGE_W{1'b0}};
      rx_captured      <= 1'b0;
    end else begin
      report_valid <= head_complete;
      report_slot <= pop_slot;
      report_malformed <= |entry_malformed[head];
      report_missing <= |entry_missing[head];
      report_peaks <= entry_peak[head];
      report_age <= older(entry_age[head]);
      report_captured <= entry_captured[head];

      peak_valid <= report_valid;
      peak_slot <= report_slot;
      peak_code        <= report_malformed ? PFD_ST_MALFORMED[STATUS_W-1:0] :
          report_missing ? PFD_ST_MISSING[STATUS_W-1:0] : PFD_ST_OK[STATUS_W-1:0];
      peak_max <= (pair_max_0 > pair_max_1) ? pair_max_0 : pair_max_1;
      peak_age <= older(report_age);
      peak_captured <= report_captured;

      rx_done <= peak_valid;
      rx_slot <= peak_slot;
      rx_code <= peak_code;
      rx_shift <= shift_of_peak;
      rx_age <= older(peak_age);
      rx_captured <= peak_captured;
    end
  end

endmodule
