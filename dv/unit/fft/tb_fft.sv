module tb_fft;

  `include "pfd_defs.vh"

  localparam int ClockPeriod = 10;
  localparam int Beats = 512;
  localparam int MaxCases = 16;
  localparam int Ports = 4;
  localparam int CycleLimit = 400000;
  // the unit's logic leaves reset on the second rising edge after rst_n rises
  localparam int LocalReleaseEdges = 2;
  localparam int InvShiftSample = 36;
  localparam longint SlotLatency = 549;
  localparam longint GatherLatency = 37;
  localparam longint InverseLatency = 38;

  // stream kinds of one antenna block
  localparam int KindGood = 0;
  localparam int KindShort = 1;
  localparam int KindLong = 2;
  localparam int KindCut = 3;
  localparam int KindMissing = 4;
  localparam int KindBadStart = 5;
  localparam int KindOlderFirst = 6;

  // receive codes
  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeMalformed = 4'd4;
  localparam logic [3:0] CodeMissing = 4'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int checks = 0;
  int errors = 0;
  bit abort = 1'b0;
  // the engine sources stop while the engines are flushed, reception goes on
  bit halt = 1'b0;
  bit verbose = 1'b0;

  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CycleLimit)) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // ports of the unit
  logic        tvalid                [Ports];
  wire  [ 3:0] tready;
  logic [31:0] tdata                 [Ports];
  logic [24:0] tuser                 [Ports];
  logic        tlast                 [Ports];
  logic        sch_flush = 1'b0;
  logic        ctl_enable;
  logic        sch_bind_valid;
  logic        sch_bind_slot;
  logic [15:0] sch_bind_block;
  logic [ 3:0] sch_bind_mask;
  logic [ 7:0] sch_bind_prefix;
  wire         fft_rx_done;
  wire         fft_rx_slot;
  wire  [ 3:0] fft_rx_code;
  wire  [ 3:0] fft_rx_shift;
  wire  [ 1:0] fft_rx_beat;
  logic        sch_rx_stop;
  logic        sch_rx_stop_slot;
  logic        sch_fwd_start;
  logic        sch_fwd_src;
  logic        sch_fwd_slot;
  logic [ 1:0] sch_fwd_ant;
  logic [ 3:0] sch_fwd_shift;
  wire         fft_fwd_idle;
  logic        ilv_gather_valid;
  logic [63:0] ilv_gather_data;
  wire         fft_fwd_valid;
  wire  [ 8:0] fft_fwd_addr;
  wire  [63:0] fft_fwd_data;
  wire         fft_fwd_last;
  logic        sch_slot_release;
  logic        sch_slot_release_slot;
  logic        sch_inv_valid;
  logic [95:0] sch_inv_data;
  logic        sch_inv_last;
  logic [ 4:0] sch_inv_sh;
  wire         fft_inv_valid;
  wire  [ 8:0] fft_inv_addr;
  wire  [63:0] fft_inv_data;
  wire         fft_inv_last;
  wire  [ 1:0] fft_inv_sat;
  wire         fft_perr;

  pfd_fft u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_flush            (sch_flush),
      .s_axis_ant0_tvalid   (tvalid[0]),
      .s_axis_ant0_tready   (tready[0]),
      .s_axis_ant0_tdata    (tdata[0]),
      .s_axis_ant0_tuser    (tuser[0]),
      .s_axis_ant0_tlast    (tlast[0]),
      .s_axis_ant1_tvalid   (tvalid[1]),
      .s_axis_ant1_tready   (tready[1]),
      .s_axis_ant1_tdata    (tdata[1]),
      .s_axis_ant1_tuser    (tuser[1]),
      .s_axis_ant1_tlast    (tlast[1]),
      .s_axis_ant2_tvalid   (tvalid[2]),
      .s_axis_ant2_tready   (tready[2]),
      .s_axis_ant2_tdata    (tdata[2]),
      .s_axis_ant2_tuser    (tuser[2]),
      .s_axis_ant2_tlast    (tlast[2]),
      .s_axis_ant3_tvalid   (tvalid[3]),
      .s_axis_ant3_tready   (tready[3]),
      .s_axis_ant3_tdata    (tdata[3]),
      .s_axis_ant3_tuser    (tuser[3]),
      .s_axis_ant3_tlast    (tlast[3]),
      .ctl_enable           (ctl_enable),
      .sch_job_waiting      (1'b0),
      .sch_bind_valid       (sch_bind_valid),
      .sch_bind_slot        (sch_bind_slot),
      .sch_bind_block       (sch_bind_block),
      .sch_bind_mask        (sch_bind_mask),
      .sch_bind_prefix      (sch_bind_prefix),
      .fft_rx_done          (fft_rx_done),
      .fft_rx_slot          (fft_rx_slot),
      .fft_rx_code          (fft_rx_code),
      .fft_rx_shift         (fft_rx_shift),
      .fft_rx_beat          (fft_rx_beat),
      .sch_rx_stop          (sch_rx_stop),
      .sch_rx_stop_slot     (sch_rx_stop_slot),
      .sch_fwd_start        (sch_fwd_start),
      .sch_fwd_src          (sch_fwd_src),
      .sch_fwd_slot         (sch_fwd_slot),
      .sch_fwd_ant          (sch_fwd_ant),
      .sch_fwd_shift        (sch_fwd_shift),
      .fft_fwd_idle         (fft_fwd_idle),
      .ilv_gather_valid     (ilv_gather_valid),
      .ilv_gather_data      (ilv_gather_data),
      .fft_fwd_valid        (fft_fwd_valid),
      .fft_fwd_addr         (fft_fwd_addr),
      .fft_fwd_data         (fft_fwd_data),
      .fft_fwd_last         (fft_fwd_last),
      .sch_slot_release     (sch_slot_release),
      .sch_slot_release_slot(sch_slot_release_slot),
      .sch_inv_valid        (sch_inv_valid),
      .sch_inv_data         (sch_inv_data),
      .sch_inv_last         (sch_inv_last),
      .sch_inv_sh           (sch_inv_sh),
      .fft_inv_valid        (fft_inv_valid),
      .fft_inv_addr         (fft_inv_addr),
      .fft_inv_data         (fft_inv_data),
      .fft_inv_last         (fft_inv_last),
      .fft_inv_sat          (fft_inv_sat),
      .fft_perr             (fft_perr)
  );

  // vectors of the bit-true model
  string        vector_dir;
  int           fwd_count = 0;
  int           inv_count = 0;
  string        fwd_name      [MaxCases];
  string        inv_name      [MaxCases];
  logic  [63:0] fwd_in        [MaxCases] [Beats];
  logic  [63:0] fwd_out       [MaxCases] [Beats];
  logic  [63:0] fwd_out_soft  [MaxCases] [Beats];
  int           fwd_shift     [MaxCases];
  logic  [95:0] inv_in        [MaxCases] [Beats];
  logic  [63:0] inv_out       [MaxCases] [Beats];
  logic  [ 1:0] inv_sat       [MaxCases] [Beats];
  int           inv_sh        [MaxCases];

  task automatic load_vectors();
    string        line;
    string        name;
    int           fd;
    logic  [63:0] beats64 [Beats];
    logic  [95:0] beats96 [Beats];
    logic  [63:0] expected[Beats];
    logic  [ 1:0] flags   [Beats];
    logic  [ 4:0] value   [    1];
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $fatal(1, "no +vectors=DIR");
    end
    fd = $fopen({vector_dir, "/cases.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/cases.txt", vector_dir);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", name) != 1) continue;
      if (name.substr(0, 3) == "fwd_") begin
        $readmemh({vector_dir, "/", name, "/in.hex"}, beats64);
        $readmemh({vector_dir, "/", name, "/out.hex"}, expected);
        $readmemh({vector_dir, "/", name, "/shift.hex"}, value);
        fwd_name[fwd_count] = name;
        fwd_in[fwd_count]   = beats64;
        fwd_out[fwd_count]  = expected;
        $readmemh({vector_dir, "/", name, "/out_soft.hex"}, expected);
        fwd_out_soft[fwd_count] = expected;
        fwd_shift[fwd_count] = int'(value[0]);
        fwd_count++;
      end else begin
        $readmemh({vector_dir, "/", name, "/in.hex"}, beats96);
        $readmemh({vector_dir, "/", name, "/out.hex"}, expected);
        $readmemh({vector_dir, "/", name, "/sat.hex"}, flags);
        $readmemh({vector_dir, "/", name, "/sh.hex"}, value);
        inv_name[inv_count] = name;
        inv_in[inv_count]   = beats96;
        inv_out[inv_count]  = expected;
        inv_sat[inv_count]  = flags;
        inv_sh[inv_count]   = int'(value[0]);
        inv_count++;
      end
    end
    $fclose(fd);
    if (fwd_count == 0 || inv_count == 0) begin
      $fatal(1, "no transform cases in %s", vector_dir);
    end
    $display("%0d forward and %0d inverse cases from %s", fwd_count, inv_count, vector_dir);
  endtask

  // start beat information
  function automatic logic [7:0] number_check(input logic [15:0] number);
    logic [7:0] register = 8'd0;
    logic feedback;
    for (int position = 15; position >= 0; position--) begin
      feedback = register[7] ^ number[position];
      register = {register[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return register;
  endfunction

  function automatic logic [24:0] start_tuser(input logic [15:0] number);
    return {number_check(number), number, 1'b1};
  endfunction

  // antenna streams: {tdata, tuser, tlast} per beat
  logic [57:0] port_queue[Ports][$];
  int port_gap[Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    always @(posedge clk) begin
      if (!rst_n || abort) begin
        tvalid[port] <= 1'b0;
      end else begin
        if (tvalid[port] && tready[port]) begin
          void'(port_queue[port].pop_front());
        end
        if (port_queue[port].size() > 0 && ($urandom_range(
                99
            ) >= port_gap[port] || (tvalid[port] && !tready[port]))) begin
          tvalid[port] <= 1'b1;
          {tdata[port], tuser[port], tlast[port]} <= port_queue[port][0];
        end else begin
          tvalid[port] <= 1'b0;
          tdata[port]  <= 32'hx;
          tuser[port]  <= 25'hx;
          tlast[port]  <= 1'bx;
        end
      end
    end
  end

  function automatic logic [31:0] sample_of(input int case_index, input int index);
    logic [63:0] beat = fwd_in[case_index][index%Beats];
    return (index < Beats) ? beat[31:0] : beat[63:32];
  endfunction

  // one block on one port in the shape of its kind
  task automatic queue_block(input int port, input logic [15:0] number, input int prefix,
                             input int case_index, input int kind);
    int length = prefix + 2 * Beats;
    logic [24:0] user;
    logic [31:0] data;
    case (kind)
      KindShort: length = prefix + 600;
      KindLong:  length = prefix + 2 * Beats + 7;
      KindCut:   length = prefix + 300;
      default:   length = prefix + 2 * Beats;
    endcase
    for (int beat = 0; beat < length; beat++) begin
      user = (beat == 0) ? start_tuser(number) : 25'd0;
      if (beat == 0 && kind == KindBadStart) begin
        user[24:17] = ~user[24:17];
      end
      // a start flag with a wrong check inside the block is plain data
      if (beat == prefix + 77) begin
        user = start_tuser(number + 16'd1);
        user[17] = ~user[17];
      end
      if (beat < prefix) begin
        data = sample_of(case_index, 2 * Beats - prefix + beat);
      end else if (beat < prefix + 2 * Beats) begin
        data = sample_of(case_index, beat - prefix);
      end else begin
        data = $urandom();
      end
      port_queue[port].push_back({data, user, kind != KindCut && beat == length - 1});
    end
  endtask

  task automatic queue_noise_block(input int port, input logic [15:0] number, input int length);
    for (int beat = 0; beat < length; beat++) begin
      port_queue[port].push_back(
          {$urandom(), (beat == 0) ? start_tuser(number) : 25'd0, beat == length - 1});
    end
  endtask

  // jobs as pfd_sch announces them
  typedef struct {
    logic [15:0] number;
    logic [3:0]  mask;
    int          prefix;
    int          slot;
    int          shift;
    int          case_index[Ports];
    int          kind[Ports];
    logic [3:0]  code;
    int          serial;
    bit          stop;
    int          beat_cycles;
    longint      first_start;
    longint      first_beat;
  } job_t;

  typedef struct {
    int source;
    int slot;
    int antenna;
    int shift;
    int case_index;
    int release_slot;
  } start_t;

  job_t   expected_jobs     [$];
  start_t start_queue       [$];
  int     release_queue     [$];
  int     fwd_expect        [$];
  bit     fwd_expect_soft   [$];
  int     inv_expect        [$];
  int     inv_requests      [$];
  int     sh_pending        [$];
  int     jobs_bound = 0;
  int     jobs_reported = 0;
  int     fwd_done = 0;
  int     inv_done = 0;
  int     gather_gap = 0;
  int     inv_gap = 0;

  // reception stops: jobs to stop in announcement order, each at its cycle or later
  typedef struct {
    longint due;
    int     serial;
    int     slot;
  } stop_t;

  stop_t  stop_queue            [$];
  longint stop_cycle            [int];
  longint last_report_cycle = 0;
  int     stop_delay_max = 0;
  int     jobs_stopped = 0;
  int     jobs_released = 0;
  int     stray_stops = 0;
  int     report_stops = 0;
  int     beat_lag_count        [5];
  bit     stray_stop_on = 1'b0;
  bit     binding = 1'b0;

  task automatic tick();
    @(posedge clk);
  endtask

  task automatic bind_job(input job_t job);
    // no stray stop may meet the announcement
    binding = 1'b1;
    tick();
    job.serial = jobs_bound;
    sch_bind_valid  <= 1'b1;
    sch_bind_slot   <= job.slot[0];
    sch_bind_block  <= job.number;
    sch_bind_mask   <= job.mask;
    sch_bind_prefix <= job.prefix[7:0];
    tick();
    sch_bind_valid  <= 1'b0;
    sch_bind_slot   <= 1'bx;
    sch_bind_block  <= 16'hx;
    sch_bind_mask   <= 4'hx;
    sch_bind_prefix <= 8'hx;
    if (!abort) begin
      expected_jobs.push_back(job);
      jobs_bound++;
      if (job.stop) begin
        stop_queue.push_back('{due: longint'(cycle) + longint'($urandom_range(stop_delay_max)),
                             serial: job.serial, slot: job.slot});
      end
    end
    // one quiet cycle, so that no signal gets two assignments in one time step
    tick();
    binding = 1'b0;
  endtask

  // a job of one shift group, with at most one faulty port whose next job is clean
  function automatic job_t make_job(input int index, input logic [15:0] number,
                                    input logic [3:0] forced, input int fault_kind,
                                    input int fault_port);
    job_t job;
    int group[$];
    int anchor = $urandom_range(fwd_count - 1);
    for (int c = 0; c < fwd_count; c++) begin
      if (fwd_shift[c] == fwd_shift[anchor]) group.push_back(c);
    end
    job.number = number;
    job.mask   = 4'($urandom_range(15)) | forced;
    if (fault_kind != KindGood) job.mask[fault_port] = 1'b1;
    if (job.mask == 4'd0) job.mask[$urandom_range(3)] = 1'b1;
    job.prefix = $urandom_range(16, 128);
    job.slot = index % 2;
    job.shift = fwd_shift[anchor];
    job.code = CodeOk;
    job.serial = 0;
    job.stop = 1'b0;
    job.beat_cycles = 0;
    job.first_start = -1;
    job.first_beat = -1;
    for (int port = 0; port < Ports; port++) begin
      job.case_index[port] = group[$urandom_range(group.size()-1)];
      job.kind[port] = KindGood;
    end
    if (fault_kind != KindGood) begin
      job.kind[fault_port] = fault_kind;
      job.code = (fault_kind == KindMissing || fault_kind == KindBadStart) ? CodeMissing :
          CodeMalformed;
    end else if (index % 4 == 2) begin
      job.kind[$urandom_range(3)] = KindOlderFirst;
    end
    return job;
  endfunction

  task automatic queue_job_blocks(input job_t job);
    for (int port = 0; port < Ports; port++) begin
      if (!job.mask[port]) begin
        if ($urandom_range(1) == 0) queue_noise_block(port, job.number, job.prefix + 2 * Beats);
        continue;
      end
      if (job.kind[port] == KindOlderFirst) begin
        queue_noise_block(port, job.number - 16'd9, 200);
      end
      if (job.kind[port] != KindMissing) begin
        queue_block(port, job.number, job.prefix, job.case_index[port], job.kind[port]);
      end
    end
  endtask

  // jobs in order: the binder holds two, each next to the other slot
  task automatic run_jobs(input int count, input logic [15:0] first_number);
    logic [15:0] number = first_number;
    logic [3:0] forced = 4'd0;
    job_t job;
    int fault_kind;
    int fault_port;
    for (int index = 0; index < count; index++) begin
      fault_kind = KindGood;
      fault_port = 0;
      // every other job has one faulty port, the faults in turn
      if (index < count - 1 && index % 2 == 1) begin
        fault_kind = KindShort + (index / 2) % (KindBadStart - KindShort + 1);
        fault_port = $urandom_range(3);
      end
      job = make_job(index, number, forced, fault_kind, fault_port);
      forced = 4'd0;
      if (fault_kind != KindGood) forced[fault_port] = 1'b1;
      while (jobs_bound - jobs_reported >= 2 && !abort) tick();
      if (abort) return;
      bind_job(job);
      if (abort) return;
      queue_job_blocks(job);
      number = number + 16'($urandom_range(1, 3));
    end
  endtask

  // clean jobs, about half of them stopped at a random point of their reception
  task automatic run_stopped_jobs(input int count, input logic [15:0] first_number);
    logic [15:0] number = first_number;
    job_t job;
    for (int index = 0; index < count; index++) begin
      job = make_job(index, number, 4'd0, KindGood, 0);
      job.stop = ($urandom_range(1) == 1);
      // stopped jobs go fast, so the four slot holders of pfd_sch become the limit
      while ((jobs_bound - jobs_reported >= 2 || jobs_bound - jobs_released >= 4) && !abort) tick();
      if (abort) return;
      bind_job(job);
      if (abort) return;
      queue_job_blocks(job);
      number = number + 16'($urandom_range(1, 3));
    end
  endtask

  // stops as pfd_sch issues them, and stray stops on a slot that no unreported job holds
  always @(posedge clk) begin
    bit slot_held[2];
    int slot;
    if (!rst_n || abort) begin
      sch_rx_stop      <= 1'b0;
      sch_rx_stop_slot <= 1'bx;
      stop_queue.delete();
    end else if (stop_queue.size() > 0 && longint'(cycle) >= stop_queue[0].due) begin
      // a job already reported gets no stop
      if (stop_queue[0].serial >= jobs_reported) begin
        sch_rx_stop      <= 1'b1;
        sch_rx_stop_slot <= stop_queue[0].slot[0];
        stop_cycle[stop_queue[0].serial] = longint'(cycle) + 1;
        jobs_stopped++;
      end else begin
        sch_rx_stop      <= 1'b0;
        sch_rx_stop_slot <= 1'bx;
      end
      void'(stop_queue.pop_front());
    end else if (stray_stop_on && u_dut.u_binder.peak_valid && $urandom_range(3) == 0) begin
      // timed from the report pipeline, so the stop comes in the cycle of the job's report
      sch_rx_stop      <= 1'b1;
      sch_rx_stop_slot <= u_dut.u_binder.peak_slot;
      report_stops++;
    end else if (stray_stop_on && !binding && $urandom_range(99) < 2) begin
      slot_held = '{1'b0, 1'b0};
      foreach (expected_jobs[index]) slot_held[expected_jobs[index].slot] = 1'b1;
      slot = $urandom_range(1);
      if (slot_held[slot]) slot = 1 - slot;
      sch_rx_stop      <= !slot_held[slot];
      sch_rx_stop_slot <= slot[0];
      if (!slot_held[slot]) stray_stops++;
    end else begin
      sch_rx_stop      <= 1'b0;
      sch_rx_stop_slot <= 1'bx;
    end
  end

  // receive results and the transforms that follow them
  always @(posedge clk) begin
    job_t   job;
    start_t request;
    bit     stopped;
    bit     beat_owner;
    int     beat_lag;
    // first handshake of a job's start beat on one of its ports
    for (int port = 0; port < Ports; port++) begin
      if (!rst_n || abort || !(tvalid[port] && tready[port])) continue;
      foreach (expected_jobs[index]) begin
        if (expected_jobs[index].first_start < 0 && expected_jobs[index].mask[port] &&
            tuser[port] == start_tuser(
                expected_jobs[index].number
            )) begin
          expected_jobs[index].first_start = longint'(cycle);
        end
      end
    end
    // beats by slot, each for the unreported job of its slot
    for (int beat_slot = 0; beat_slot < 2; beat_slot++) begin
      if (!rst_n || abort || !fft_rx_beat[beat_slot]) continue;
      beat_owner = 1'b0;
      foreach (expected_jobs[index]) begin
        if (!beat_owner && expected_jobs[index].slot == beat_slot) begin
          expected_jobs[index].beat_cycles++;
          if (expected_jobs[index].first_beat < 0) begin
            expected_jobs[index].first_beat = longint'(cycle);
          end
          beat_owner = 1'b1;
        end
      end
      check(beat_owner, $sformatf("fft_rx_beat of slot %0d without an unreported job", beat_slot));
    end
    if (rst_n && !abort && fft_rx_done) begin
      check(expected_jobs.size() > 0, "fft_rx_done without a waiting job");
      if (expected_jobs.size() > 0) begin
        job = expected_jobs.pop_front();
        jobs_reported++;
        if (verbose) begin
          $display("%0d: block %h slot %0d mask %b code %0d shift %0d", cycle, job.number,
                   fft_rx_slot, job.mask, fft_rx_code, fft_rx_shift);
        end
        check(fft_rx_slot == job.slot[0], $sformatf(
              "block %h: slot %0d, expected %0d", job.number, fft_rx_slot, job.slot));
        // a stopped job is reported within 8 cycles of its stop or of the report before it, with
        // any code, and its slot is released without a transform
        stopped = job.stop && stop_cycle.exists(job.serial) &&
            stop_cycle[job.serial] < longint'(cycle);
        if (stopped) begin
          check(
              longint'(cycle) - stop_cycle[job.serial] <= 8 ||
                longint'(cycle) - last_report_cycle <= 8,
              $sformatf(
              "block %h: reported %0d cycles after its stop",
              job.number,
              longint'(cycle) - stop_cycle[job.serial]
              ));
        end else begin
          check(fft_rx_code == job.code, $sformatf(
                "block %h: code %0d, expected %0d", job.number, fft_rx_code, job.code));
          // every port that captures a whole block marks each of its beats, the first one 3
          // cycles after the port took it, or 4 when the port held it for the job ahead
          check(job.code != CodeOk || job.beat_cycles >= job.prefix + 2 * Beats, $sformatf(
                "block %h: %0d beat cycles, expected at least %0d",
                job.number,
                job.beat_cycles,
                job.prefix + 2 * Beats
                ));
          if (job.code == CodeOk) begin
            beat_lag = int'(job.first_beat - job.first_start);
            check(job.first_start >= 0 && (beat_lag == 3 || beat_lag == 4), $sformatf(
                  "block %h: first beat %0d cycles after the first start beat", job.number, beat_lag
                  ));
            if (beat_lag == 3 || beat_lag == 4) beat_lag_count[beat_lag]++;
          end
        end
        last_report_cycle = longint'(cycle);
        if (stopped) begin
          release_queue.push_back(job.slot);
        end else if (job.code == CodeOk) begin
          check(fft_rx_shift == job.shift[3:0], $sformatf(
                "block %h: shift %0d, expected %0d", job.number, fft_rx_shift, job.shift));
          for (int port = 0; port < Ports; port++) begin
            if (!job.mask[port]) continue;
            request.source = 0;
            request.slot = job.slot;
            request.antenna = port;
            request.shift = job.shift;
            request.case_index = job.case_index[port];
            request.release_slot = ((job.mask >> (port + 1)) == 4'd0) ? job.slot : -1;
            start_queue.push_back(request);
          end
          if ($urandom_range(1) == 0) begin
            request.source = 1;
            request.case_index = $urandom_range(fwd_count - 1);
            request.shift = fwd_shift[request.case_index];
            request.release_slot = -1;
            start_queue.push_back(request);
          end
        end else begin
          release_queue.push_back(job.slot);
        end
      end
    end
  end

  // forward starts: a slot transform reads for 512 cycles, a gather sends 512 beats with gaps
  initial begin
    start_t request;
    bit chained;
    sch_fwd_start    = 1'b0;
    ilv_gather_valid = 1'b0;
    forever begin
      tick();
      sch_fwd_start    <= 1'b0;
      ilv_gather_valid <= 1'b0;
      chained = 1'b0;
      if (start_queue.size() == 0 || abort || halt || !rst_n) continue;
      tick();
      while (start_queue.size() > 0 && !abort && !halt && rst_n) begin
        if (!chained) begin
          while (!fft_fwd_idle && !abort && !halt) tick();
          if (abort || halt) break;
        end
        request = start_queue.pop_front();
        sch_fwd_start <= 1'b1;
        sch_fwd_src   <= request.source[0];
        sch_fwd_slot  <= request.slot[0];
        sch_fwd_ant   <= request.antenna[1:0];
        sch_fwd_shift <= request.shift[3:0];
        fwd_expect.push_back(request.case_index);
        fwd_expect_soft.push_back(request.source == 1);
        tick();
        sch_fwd_start <= 1'b0;
        sch_fwd_src   <= 1'bx;
        sch_fwd_slot  <= 1'bx;
        sch_fwd_ant   <= 2'bx;
        sch_fwd_shift <= 4'bx;
        if (request.source == 0) begin
          ilv_gather_valid <= 1'b0;
          ilv_gather_data  <= 64'hx;
          for (int wait_cycle = 1; wait_cycle < Beats && !abort && !halt; wait_cycle++) tick();
        end else begin
          for (int beat = 0; beat < Beats && !abort && !halt; beat++) begin
            while ($urandom_range(
                99
            ) < gather_gap && !abort && !halt) begin
              ilv_gather_valid <= 1'b0;
              ilv_gather_data  <= 64'hx;
              tick();
            end
            ilv_gather_valid <= 1'b1;
            ilv_gather_data  <= fwd_in[request.case_index][beat];
            if (beat < Beats - 1) tick();
          end
        end
        if (abort || halt) break;
        if (request.release_slot >= 0) release_queue.push_back(request.release_slot);
        // the next start shares the cycle of the last beat
        chained = (start_queue.size() > 0);
      end
    end
  end

  // slot releases, sometimes late so that a block waits for its slot
  initial begin
    int slot;
    sch_slot_release = 1'b0;
    forever begin
      tick();
      if (abort || !rst_n || release_queue.size() == 0) continue;
      slot = release_queue.pop_front();
      repeat ($urandom_range(
          0, 1
      ) * $urandom_range(
          0, 900
      )) begin
        tick();
        if (abort) break;
      end
      if (abort) continue;
      sch_slot_release      <= 1'b1;
      sch_slot_release_slot <= slot[0];
      jobs_released++;
      tick();
      sch_slot_release      <= 1'b0;
      sch_slot_release_slot <= 1'bx;
    end
  end

  // inverse transforms back to back, with gaps
  initial begin
    int case_index;
    sch_inv_valid = 1'b0;
    sch_inv_last  = 1'b0;
    forever begin
      tick();
      if (abort || halt || !rst_n) begin
        sch_inv_valid <= 1'b0;
        continue;
      end
      while (inv_requests.size() > 0 && !abort && !halt) begin
        case_index = inv_requests.pop_front();
        inv_expect.push_back(case_index);
        sh_pending.push_back(inv_sh[case_index]);
        for (int beat = 0; beat < Beats && !abort && !halt; beat++) begin
          while ($urandom_range(
              99
          ) < inv_gap && !halt) begin
            sch_inv_valid <= 1'b0;
            sch_inv_data  <= 96'hx;
            sch_inv_last  <= 1'b0;
            tick();
          end
          sch_inv_valid <= 1'b1;
          sch_inv_data  <= inv_in[case_index][beat];
          sch_inv_last  <= (beat == Beats - 1);
          tick();
        end
      end
      sch_inv_valid <= 1'b0;
      sch_inv_data  <= 96'hx;
      sch_inv_last  <= 1'b0;
    end
  end

  // the output shift is valid only in the cycle in which the engine samples it, a fixed number of
  // cycles after the last input beat, and random in every other cycle
  longint sh_cycle[$];

  always @(posedge clk) begin
    if (!rst_n || abort || halt) begin
      sch_inv_sh <= 5'($urandom());
      sh_cycle.delete();
    end else begin
      if (sch_inv_valid && sch_inv_last) begin
        sh_cycle.push_back(longint'(cycle) + longint'(InvShiftSample));
      end
      if (sh_cycle.size() > 0 && sh_pending.size() > 0 && longint'(cycle) + 1 == sh_cycle[0]) begin
        sch_inv_sh <= sh_pending[0][4:0];
        void'(sh_cycle.pop_front());
        void'(sh_pending.pop_front());
      end else begin
        sch_inv_sh <= 5'($urandom());
      end
    end
  end

  // output checks
  int fwd_beat = 0;
  int inv_beat = 0;

  always @(posedge clk) begin
    int case_index;
    logic [63:0] expected_beat;
    if (rst_n && !abort && fft_fwd_valid) begin
      check(fwd_expect.size() > 0, "forward output without a transform");
      if (fwd_expect.size() > 0) begin
        case_index = fwd_expect[0];
        check(fft_fwd_addr == 9'(fwd_beat), $sformatf(
              "forward beat %0d has address %0d", fwd_beat, fft_fwd_addr));
        expected_beat = fwd_expect_soft[0] ? fwd_out_soft[case_index][fwd_beat] :
            fwd_out[case_index][fwd_beat];
        check(fft_fwd_data === expected_beat, $sformatf(
              "%s%s beat %0d: %h, expected %h",
              fwd_name[case_index],
              fwd_expect_soft[0] ? " (soft)" : "",
              fwd_beat,
              fft_fwd_data,
              expected_beat
              ));
        check(fft_fwd_last == (fwd_beat == Beats - 1), "fft_fwd_last");
        fwd_beat++;
        if (fwd_beat == Beats) begin
          fwd_beat = 0;
          void'(fwd_expect.pop_front());
          void'(fwd_expect_soft.pop_front());
          fwd_done++;
        end
      end
    end
    if (rst_n && !abort && fft_inv_valid) begin
      check(inv_expect.size() > 0, "inverse output without a transform");
      if (inv_expect.size() > 0) begin
        case_index = inv_expect[0];
        check(fft_inv_addr == 9'(inv_beat), $sformatf(
              "inverse beat %0d has address %0d", inv_beat, fft_inv_addr));
        check(fft_inv_data === inv_out[case_index][inv_beat], $sformatf(
              "%s beat %0d: %h, expected %h",
              inv_name[case_index],
              inv_beat,
              fft_inv_data,
              inv_out[case_index][inv_beat]
              ));
        check(fft_inv_sat === inv_sat[case_index][inv_beat], $sformatf(
              "%s beat %0d: saturation %b, expected %b",
              inv_name[case_index],
              inv_beat,
              fft_inv_sat,
              inv_sat[case_index][inv_beat]
              ));
        check(fft_inv_last == (inv_beat == Beats - 1), "fft_inv_last");
        inv_beat++;
        if (inv_beat == Beats) begin
          inv_beat = 0;
          void'(inv_expect.pop_front());
          inv_done++;
        end
      end
    end
    if (rst_n && !abort) begin
      check(!fft_perr, "parity error");
      check(!(sch_fwd_start && !fft_fwd_idle), "forward start while busy");
    end
  end

  // output beat 0 of every transform comes a fixed number of cycles after its input
  longint fwd_first        [$];
  longint inv_first        [$];
  int     gather_beats = 0;

  always @(posedge clk) begin
    if (!rst_n || abort || halt) begin
      fwd_first.delete();
      inv_first.delete();
      gather_beats = 0;
    end else begin
      // a gather ends in the cycle of the next start at the latest
      if (ilv_gather_valid) begin
        gather_beats++;
        if (gather_beats == Beats) begin
          fwd_first.push_back(longint'(cycle) + GatherLatency);
          gather_beats = 0;
        end
      end
      if (sch_fwd_start && !sch_fwd_src) fwd_first.push_back(longint'(cycle) + SlotLatency);
      if (sch_inv_valid && sch_inv_last) inv_first.push_back(longint'(cycle) + InverseLatency);
      if (fft_fwd_valid && fft_fwd_addr == 9'd0) begin
        check(fwd_first.size() > 0 && fwd_first[0] == longint'(cycle), $sformatf(
              "forward output at cycle %0d, expected %0d", cycle, fwd_first[0]));
        void'(fwd_first.pop_front());
      end
      if (fft_inv_valid && fft_inv_addr == 9'd0) begin
        check(inv_first.size() > 0 && inv_first[0] == longint'(cycle), $sformatf(
              "inverse output at cycle %0d, expected %0d", cycle, inv_first[0]));
        void'(inv_first.pop_front());
      end
    end
  end

  task automatic wait_idle(input int limit);
    int waited = 0;
    while (waited < limit && (expected_jobs.size() > 0 || start_queue.size() > 0 ||
                              fwd_expect.size() > 0 || inv_expect.size() > 0 ||
                              inv_requests.size() > 0 || release_queue.size() > 0)) begin
      tick();
      waited++;
    end
    check(waited < limit, $sformatf(
          "work left after %0d cycles: %0d jobs, %0d starts, %0d forward, %0d inverse",
          limit,
          expected_jobs.size(),
          start_queue.size(),
          fwd_expect.size(),
          inv_expect.size()
          ));
    repeat (1200) tick();
  endtask

  task automatic clear_work();
    expected_jobs.delete();
    start_queue.delete();
    release_queue.delete();
    fwd_expect.delete();
    fwd_expect_soft.delete();
    inv_expect.delete();
    inv_requests.delete();
    sh_pending.delete();
    for (int port = 0; port < Ports; port++) port_queue[port].delete();
    stop_queue.delete();
    stop_cycle.delete();
    jobs_bound = 0;
    jobs_reported = 0;
    jobs_released = 0;
    fwd_beat = 0;
    inv_beat = 0;
  endtask

  task automatic reset_unit(input int cycles);
    // the sources drop their beats with the reset, which the port checks allow
    abort = 1'b1;
    rst_n <= 1'b0;
    tick();
    sch_bind_valid <= 1'b0;
    sch_fwd_start <= 1'b0;
    sch_slot_release <= 1'b0;
    ilv_gather_valid <= 1'b0;
    sch_inv_valid <= 1'b0;
    clear_work();
    repeat (cycles) tick();
    rst_n <= 1'b1;
    repeat (LocalReleaseEdges) tick();
    abort = 1'b0;
  endtask

  // sch_flush for PFD_FLUSH_CYCLES cycles; the beats that left before the registered copy took
  // hold are still compared, the transforms in flight are dropped
  int flushes = 0;

  task automatic flush_engines();
    halt = 1'b1;
    sch_flush <= 1'b1;
    repeat (3) tick();
    check(fwd_expect.size() > 0 && inv_expect.size() > 0, $sformatf(
          "flush with %0d forward and %0d inverse transforms in flight",
          fwd_expect.size(),
          inv_expect.size()
          ));
    start_queue.delete();
    fwd_expect.delete();
    fwd_expect_soft.delete();
    inv_expect.delete();
    inv_requests.delete();
    sh_pending.delete();
    fwd_beat = 0;
    inv_beat = 0;
    repeat (PFD_FLUSH_CYCLES - 3) tick();
    sch_flush <= 1'b0;
    // new work is sampled from the second cycle after sch_flush falls
    tick();
    halt = 1'b0;
    flushes++;
  endtask

  task automatic queue_gathers();
    for (int c = 0; c < fwd_count; c++) begin
      start_queue.push_back('{source: 1, slot: 0, antenna: 0, shift: fwd_shift[c],
                            case_index: c, release_slot: -1});
    end
  endtask

  task automatic queue_inverse(input int passes);
    for (int pass = 0; pass < passes; pass++) begin
      for (int c = 0; c < inv_count; c++) inv_requests.push_back(c);
    end
  endtask

  initial begin
    int fwd_before;
    int inv_before;
    verbose = $test$plusargs("verbose");
    load_vectors();
    ctl_enable       = 1'b1;
    sch_bind_valid   = 1'b0;
    sch_slot_release = 1'b0;
    for (int port = 0; port < Ports; port++) port_gap[port] = 0;
    reset_unit(5);

    // every forward case through the gather, back to back, then with gaps
    for (int pass = 0; pass < 2; pass++) begin
      gather_gap = (pass == 0) ? 0 : 40;
      for (int c = 0; c < fwd_count; c++) begin
        start_queue.push_back('{source: 1, slot: 0, antenna: 0, shift: fwd_shift[c],
                              case_index: c, release_slot: -1});
      end
      wait_idle(40000);
    end
    check(fwd_done == 2 * fwd_count, $sformatf("%0d gather transforms done", fwd_done));

    // inverse cases back to back, without and with gaps, while jobs run
    inv_gap = 0;
    queue_inverse(1);
    wait_idle(20000);
    inv_gap = 30;
    queue_inverse(2);

    // jobs through the framers and the sample slots
    for (int port = 0; port < Ports; port++) port_gap[port] = $urandom_range(0, 40);
    gather_gap = 25;
    fwd_before = fwd_done;
    run_jobs(14, 16'hfff4);
    wait_idle(200000);
    check(fwd_done > fwd_before, "no transform from the sample slots");
    check(inv_done == 3 * inv_count, $sformatf("%0d inverse transforms done", inv_done));

    // reception stops at any point of a job's blocks, and stray stops that name no job
    fwd_before = fwd_done;
    stop_delay_max = 2500;
    stray_stop_on = 1'b1;
    run_stopped_jobs(16, 16'h0480);
    wait_idle(200000);
    stray_stop_on = 1'b0;
    check(jobs_stopped >= 4 && stray_stops > 0 && report_stops > 0, $sformatf(
          "%0d jobs, %0d stray stops and %0d stops in a report cycle",
          jobs_stopped,
          stray_stops,
          report_stops
          ));
    check(fwd_done > fwd_before, "no transform between the stopped jobs");

    // a flush of both engines in mid-transform while a job is received, then clean transforms;
    // the job's block arrives over more cycles than the flush comes after its start
    fwd_before = fwd_done;
    inv_before = inv_done;
    gather_gap = 0;
    inv_gap = 0;
    queue_gathers();
    queue_inverse(1);
    fork
      run_jobs(1, 16'h0300);
    join_none
    repeat ($urandom_range(200, 700)) tick();
    check(jobs_reported == jobs_bound - 1, "reception of the job does not span the flush");
    flush_engines();
    gather_gap = 10;
    inv_gap = 10;
    queue_gathers();
    queue_inverse(1);
    wait_idle(60000);
    check(fwd_done - fwd_before > fwd_count, $sformatf(
          "%0d forward transforms after the flush", fwd_done - fwd_before));
    check(inv_done - inv_before >= inv_count, $sformatf(
          "%0d inverse transforms after the flush", inv_done - inv_before));

    // reset in mid-traffic, then clean jobs from the first cycle after it
    inv_gap = 10;
    queue_inverse(1);
    fork
      run_jobs(3, 16'h0100);
    join_none
    repeat ($urandom_range(1500, 4000)) tick();
    reset_unit(3);
    fwd_before = fwd_done;
    inv_done   = 0;
    queue_inverse(1);
    run_jobs(4, 16'h0200);
    wait_idle(60000);
    check(fwd_done > fwd_before, "no transform after the reset");
    check(inv_done == inv_count, "inverse transforms after the reset");

    $display("%0d checks, %0d errors, %0d forward and %0d inverse transforms, %0d stops, %0d flushes",
             checks, errors, fwd_done, inv_done, jobs_stopped, flushes);
    $display("first beat of a job %0d times 3 cycles and %0d times 4 cycles after its start beat",
             beat_lag_count[3], beat_lag_count[4]);
    check(beat_lag_count[3] > 0, "no job with a first beat 3 cycles after its start beat");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
