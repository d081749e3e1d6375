module tb_map;

  `include "pfd_defs.vh"

  localparam int ClockPeriod = 10;
  localparam int Rounds = 4;
  localparam int Users = PFD_NU;
  localparam int Contexts = Rounds * Users;
  localparam int Beats = PFD_N / 2;
  localparam int Steps = PFD_N;
  localparam int Lanes = 2;
  localparam int AppW = 16 * 10;
  localparam longint LlrLatency = 3;
  localparam longint SoftLatency = 11;
  localparam longint VarLatency = 13;
  localparam longint WatchdogCycles = 600000;
  localparam int ErrorsShown = 20;
  localparam int ResetRound = 1;
  localparam int ResetCycle = 700;
  localparam int ResetCycles = 3;
  // the unit's logic leaves reset on the second rising edge after rst_n rises
  localparam int LocalReleaseEdges = 2;
  localparam int FlushRound = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge of the asynchronous reset before the first clock edge
  initial #1 rst_n = 1'b0;

  // device under test
  logic                   sch_flush = 1'b0;
  logic                   sch_ctx_valid = 1'b0;
  logic [            2:0] sch_ctx_user = '0;
  logic                   sch_ctx_mode = 1'b0;
  logic [ PFD_GAIN_W-1:0] sch_ctx_q0 = '0;
  logic [  PFD_VAR_W-1:0] sch_ctx_var = '0;
  logic [PFD_SHIFT_W-1:0] sch_ctx_sh = '0;
  logic                   ic_tz_valid = 1'b0;
  logic [            8:0] ic_tz_addr = '0;
  logic [            2:0] ic_tz_user = '0;
  logic [ PFD_PAIR_W-1:0] ic_tz_data = '0;
  logic                   ic_tz_last = 1'b0;
  wire                    map_llr_valid;
  wire  [            8:0] map_llr_addr;
  wire  [            2:0] map_llr_user;
  wire  [           31:0] map_llr_data;
  wire                    map_llr_last;
  logic                   lane_valid           [Lanes];
  logic [            9:0] lane_step            [Lanes];
  logic [           15:0] lane_ext             [Lanes];
  logic [       AppW-1:0] lane_app             [Lanes];
  logic [            2:0] lane_user            [Lanes];
  logic                   lane_last            [Lanes];
  wire  [      Lanes-1:0] dec_ext_valid;
  wire  [   Lanes*10-1:0] dec_ext_step;
  wire  [   Lanes*16-1:0] dec_ext_data;
  wire  [ Lanes*AppW-1:0] dec_app_data;
  wire  [    Lanes*3-1:0] dec_ext_user;
  wire  [      Lanes-1:0] dec_ext_last;
  wire  [      Lanes-1:0] map_sv_valid;
  wire  [   Lanes*10-1:0] map_sv_step;
  wire  [   Lanes*32-1:0] map_sv_data;
  wire  [      Lanes-1:0] map_var_valid;
  wire  [    Lanes*3-1:0] map_var_user;
  wire  [   Lanes*16-1:0] map_var;
  wire  [   Lanes*16-1:0] map_sv_peak;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_bus
    assign dec_ext_valid[lane] = lane_valid[lane];
    assign dec_ext_step[10*lane+:10] = lane_step[lane];
    assign dec_ext_data[16*lane+:16] = lane_ext[lane];
    assign dec_app_data[AppW*lane+:AppW] = lane_app[lane];
    assign dec_ext_user[3*lane+:3] = lane_user[lane];
    assign dec_ext_last[lane] = lane_last[lane];
  end

  pfd_map u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sch_flush    (sch_flush),
      .sch_ctx_valid(sch_ctx_valid),
      .sch_ctx_user (sch_ctx_user),
      .sch_ctx_mode (sch_ctx_mode),
      .sch_ctx_q0   (sch_ctx_q0),
      .sch_ctx_var  (sch_ctx_var),
      .sch_ctx_sh   (sch_ctx_sh),
      .ic_tz_valid  (ic_tz_valid),
      .ic_tz_addr   (ic_tz_addr),
      .ic_tz_user   (ic_tz_user),
      .ic_tz_data   (ic_tz_data),
      .ic_tz_last   (ic_tz_last),
      .map_llr_valid(map_llr_valid),
      .map_llr_addr (map_llr_addr),
      .map_llr_user (map_llr_user),
      .map_llr_data (map_llr_data),
      .map_llr_last (map_llr_last),
      .dec_ext_valid(dec_ext_valid),
      .dec_ext_step (dec_ext_step),
      .dec_ext_data (dec_ext_data),
      .dec_ext_user (dec_ext_user),
      .dec_ext_last (dec_ext_last),
      .dec_app_data (dec_app_data),
      .map_sv_valid (map_sv_valid),
      .map_sv_step  (map_sv_step),
      .map_sv_data  (map_sv_data),
      .map_var_valid(map_var_valid),
      .map_var_user (map_var_user),
      .map_var      (map_var),
      .map_sv_peak  (map_sv_peak)
  );

  // results
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= ErrorsShown) $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // vectors of the bit-true model
  logic [63:0] file_ctx[Contexts];
  logic [PFD_PAIR_W-1:0] file_tz[Contexts*Beats];
  logic [31:0] file_llr[Contexts*Beats];
  logic [15:0] file_ext[Contexts*Steps];
  logic [AppW-1:0] file_app[Contexts*Steps];
  logic [9:0] file_step[Contexts*Steps];
  logic [31:0] file_sv[Contexts*Steps];
  logic [31:0] file_block[Contexts];

  function automatic logic context_mode(input int index);
    return file_ctx[index][56];
  endfunction

  function automatic logic [2:0] context_user(input int index);
    return file_ctx[index][55:53];
  endfunction

  // expected outputs, each with the cycle it is due
  typedef struct {
    longint      due;
    int          index;
    logic [8:0]  addr;
    logic [2:0]  user;
    logic        last;
    logic [31:0] data;
  } llr_t;

  typedef struct {
    longint      due;
    int          index;
    logic [9:0]  step;
    logic [31:0] data;
  } soft_t;

  typedef struct {
    longint      due;
    int          index;
    logic [2:0]  user;
    logic [15:0] variance;
    logic [15:0] peak;
  } block_t;

  llr_t expected_llr[$];
  soft_t expected_soft[Lanes][$];
  block_t expected_block[Lanes][$];
  int llr_seen = 0;
  int qam_llr_seen = 0;
  int soft_seen = 0;
  int qam_soft_seen = 0;
  int blocks_seen = 0;
  int qam_blocks_seen = 0;
  int zero_gain_seen = 0;

  function automatic bit context_is_qam(input int index);
    return index >= 0 && context_mode(index) == 1'b1;
  endfunction

  llr_t   want_llr;
  soft_t  want_soft;
  block_t want_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(map_llr_valid !== 1'b1 && map_sv_valid === '0 && map_var_valid === '0,
            "valid output during reset");
    end else begin
      if (map_llr_valid) begin
        if (expected_llr.size() == 0) begin
          check(1'b0, $sformatf(
                "metric beat %0d of user %0d with none expected", map_llr_addr, map_llr_user));
        end else begin
          want_llr = expected_llr.pop_front();
          llr_seen++;
          if (context_is_qam(want_llr.index)) qam_llr_seen++;
          check(cycle == want_llr.due, $sformatf(
                "context %0d beat %0d: metric beat at cycle %0d, due %0d",
                want_llr.index,
                want_llr.addr,
                cycle,
                want_llr.due
                ));
          check(
              map_llr_addr === want_llr.addr && map_llr_user === want_llr.user &&
                    map_llr_last === want_llr.last,
              $sformatf(
              "context %0d: beat %0d user %0d last %0b, expected %0d, %0d, %0b",
              want_llr.index,
              map_llr_addr,
              map_llr_user,
              map_llr_last,
              want_llr.addr,
              want_llr.user,
              want_llr.last
              ));
          check(map_llr_data === want_llr.data, $sformatf(
                "context %0d beat %0d: map_llr_data %h, expected %h",
                want_llr.index,
                want_llr.addr,
                map_llr_data,
                want_llr.data
                ));
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (map_sv_valid[lane]) begin
          if (expected_soft[lane].size() == 0) begin
            check(1'b0, $sformatf("lane %0d: soft value with none expected", lane));
          end else begin
            want_soft = expected_soft[lane].pop_front();
            soft_seen++;
            if (context_is_qam(want_soft.index)) qam_soft_seen++;
            check(cycle == want_soft.due, $sformatf(
                  "lane %0d context %0d step %0d: soft value at cycle %0d, due %0d",
                  lane,
                  want_soft.index,
                  want_soft.step,
                  cycle,
                  want_soft.due
                  ));
            check(
                map_sv_step[10*lane+:10] === want_soft.step &&
                      map_sv_data[32*lane+:32] === want_soft.data,
                $sformatf(
                "lane %0d context %0d: step %0d soft value %h, expected step %0d value %h",
                lane,
                want_soft.index,
                map_sv_step[10*lane+:10],
                map_sv_data[32*lane+:32],
                want_soft.step,
                want_soft.data
                ));
          end
        end
        if (map_var_valid[lane]) begin
          if (expected_block[lane].size() == 0) begin
            check(1'b0, $sformatf("lane %0d: variance with none expected", lane));
          end else begin
            want_block = expected_block[lane].pop_front();
            blocks_seen++;
            if (context_is_qam(want_block.index)) qam_blocks_seen++;
            check(cycle == want_block.due, $sformatf(
                  "lane %0d context %0d: variance at cycle %0d, due %0d",
                  lane,
                  want_block.index,
                  cycle,
                  want_block.due
                  ));
            check(
                map_var_user[3*lane+:3] === want_block.user &&
                      map_var[16*lane+:16] === want_block.variance &&
                      map_sv_peak[16*lane+:16] === want_block.peak,
                $sformatf(
                "lane %0d context %0d: user %0d var %0d peak %0d, expected %0d, %0d, %0d",
                lane,
                want_block.index,
                map_var_user[3*lane+:3],
                map_var[16*lane+:16],
                map_sv_peak[16*lane+:16],
                want_block.user,
                want_block.variance,
                want_block.peak
                ));
          end
        end
      end
    end
  end

  // drivers; spacing 0 is every cycle, 1 a gap of 0 to 3 cycles, 2 every cycle with rare pauses
  bit stop_traffic = 1'b0;

  task automatic gap(input int spacing);
    int cycles;
    case (spacing)
      0: cycles = 0;
      1: cycles = $urandom_range(3);
      default: cycles = ($urandom_range(99) == 0) ? $urandom_range(40, 5) : 0;
    endcase
    repeat (cycles) @(negedge clk);
  endtask

  task automatic load_contexts(input int round, input int spacing);
    for (int k = 0; k < Users; k++) begin
      int index = round * Users + k;
      if (stop_traffic) return;
      sch_ctx_valid = 1'b1;
      sch_ctx_q0 = file_ctx[index][31:0];
      sch_ctx_var = file_ctx[index][47:32];
      sch_ctx_sh = file_ctx[index][52:48];
      sch_ctx_user = context_user(index);
      sch_ctx_mode = context_mode(index);
      if (file_ctx[index][31:0] == 0) zero_gain_seen++;
      @(negedge clk);
      sch_ctx_valid = 1'b0;
      sch_ctx_q0 = 'x;
      sch_ctx_var = 'x;
      sch_ctx_sh = 'x;
      gap(spacing);
    end
    repeat (PFD_MAP_CTX_LATENCY) @(negedge clk);
  endtask

  // one detector beat; a context index below zero expects the zero LLRs of a reset context
  task automatic detector_beat(input int index, input int source, input int beat);
    llr_t item;
    ic_tz_valid = 1'b1;
    ic_tz_addr = beat[8:0];
    ic_tz_user = (index >= 0) ? context_user(index) : 3'd5;
    ic_tz_data = file_tz[source*Beats+beat];
    ic_tz_last = (beat == Beats - 1);
    item.due = cycle + LlrLatency;
    item.index = index;
    item.addr = beat[8:0];
    item.user = ic_tz_user;
    item.last = ic_tz_last;
    item.data = (index >= 0) ? file_llr[index*Beats+beat] : 32'd0;
    expected_llr.push_back(item);
    @(negedge clk);
    ic_tz_valid = 1'b0;
    ic_tz_last  = 1'b0;
    ic_tz_data  = 'x;
  endtask

  task automatic drive_detector(input int round, input int spacing);
    for (int k = 0; k < Users; k++) begin
      for (int beat = 0; beat < Beats; beat++) begin
        if (stop_traffic) return;
        detector_beat(round * Users + k, round * Users + k, beat);
        gap(spacing);
      end
    end
  endtask

  task automatic drive_block(input int lane, input int index, input int user, input int spacing);
    soft_t  item;
    block_t block;
    for (int beat = 0; beat < Steps; beat++) begin
      int entry = index * Steps + beat;
      if (stop_traffic) return;
      lane_valid[lane] = 1'b1;
      lane_step[lane] = file_step[entry];
      lane_ext[lane] = file_ext[entry];
      lane_app[lane] = file_app[entry];
      lane_user[lane] = user[2:0];
      lane_last[lane] = (beat == Steps - 1);
      item.due = cycle + SoftLatency;
      item.index = index;
      item.step = file_step[entry];
      item.data = file_sv[entry];
      expected_soft[lane].push_back(item);
      if (beat == Steps - 1) begin
        block.due = cycle + VarLatency;
        block.index = index;
        block.user = user[2:0];
        block.variance = file_block[index][15:0];
        block.peak = file_block[index][31:16];
        expected_block[lane].push_back(block);
      end
      @(negedge clk);
      lane_valid[lane] = 1'b0;
      lane_last[lane]  = 1'b0;
      lane_app[lane]   = 'x;
      lane_ext[lane]   = 'x;
      gap(spacing);
    end
  endtask

  // users alternate between the lanes, as pfd_sch assigns them
  task automatic drive_lane(input int lane, input int round, input int spacing);
    for (int k = lane; k < Users; k += Lanes) begin
      int index = round * Users + k;
      drive_block(lane, index, int'(context_user(index)), spacing);
    end
  endtask

  task automatic run_round(input int round);
    $display("round %0d: contexts %s, detector spacing %0d, lane spacing %0d", round,
             (round % 2 == 0) ? "back to back" : "spaced", round % 3, (round + 1) % 3);
    load_contexts(round, (round % 2 == 0) ? 0 : 1);
    fork
      drive_detector(round, round % 3);
      drive_lane(0, round, (round + 1) % 3);
      drive_lane(1, round, (round + 2) % 3);
    join
  endtask

  task automatic drain();
    repeat (int'(VarLatency) + 8) @(negedge clk);
    check(expected_llr.size() == 0, $sformatf("%0d metric beats never came", expected_llr.size()));
    for (int lane = 0; lane < Lanes; lane++) begin
      check(expected_soft[lane].size() == 0, $sformatf(
            "lane %0d: %0d soft values never came", lane, expected_soft[lane].size()));
      check(expected_block[lane].size() == 0, $sformatf(
            "lane %0d: %0d variances never came", lane, expected_block[lane].size()));
    end
  endtask

  initial begin
    string dir;
    int seed;
    int first_qpsk;
    if (!$value$plusargs("vectors=%s", dir)) dir = "build/sim/map-vectors";
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    $readmemh({dir, "/ctx.hex"}, file_ctx);
    $readmemh({dir, "/tz.hex"}, file_tz);
    $readmemh({dir, "/llr.hex"}, file_llr);
    $readmemh({dir, "/ext.hex"}, file_ext);
    $readmemh({dir, "/app.hex"}, file_app);
    $readmemh({dir, "/step.hex"}, file_step);
    $readmemh({dir, "/sv.hex"}, file_sv);
    $readmemh({dir, "/block.hex"}, file_block);
    if ($isunknown(
            file_ctx[Contexts-1]
        ) || $isunknown(
            file_sv[Contexts*Steps-1]
        ) || $isunknown(
            file_block[Contexts-1]
        ))
      $fatal(1, "no vectors in %s", dir);

    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = 1'b0;
      lane_step[lane]  = '0;
      lane_ext[lane]   = '0;
      lane_app[lane]   = '0;
      lane_user[lane]  = '0;
      lane_last[lane]  = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (LocalReleaseEdges) @(negedge clk);

    // every round once
    for (int round = 0; round < Rounds; round++) begin
      run_round(round);
      drain();
    end

    // reset with loads and beats in flight on every path
    $display("reset at cycle %0d of round %0d", ResetCycle, ResetRound);
    fork
      run_round(ResetRound);
      begin
        repeat (ResetCycle) @(negedge clk);
        load_contexts(ResetRound, 0);
      end
      begin
        repeat (ResetCycle + 3) @(negedge clk);
        stop_traffic = 1'b1;
        rst_n = 1'b0;
      end
    join
    sch_ctx_valid = 1'b0;
    ic_tz_valid   = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = 1'b0;
      lane_last[lane]  = 1'b0;
    end
    expected_llr.delete();
    for (int lane = 0; lane < Lanes; lane++) begin
      expected_soft[lane].delete();
      expected_block[lane].delete();
    end
    repeat (ResetCycles) @(negedge clk);
    stop_traffic = 1'b0;

    // in the first cycle after the unit leaves reset: a detector beat of a reset context, a QPSK
    // decoder block (which needs no context) and the first load of the extreme round
    first_qpsk = 2 * Users;
    rst_n = 1'b1;
    repeat (LocalReleaseEdges) @(negedge clk);
    fork
      detector_beat(-1, 0, 0);
      drive_block(0, first_qpsk, int'(context_user(first_qpsk)), 0);
      load_contexts(2, 0);
    join
    drain();
    run_round(2);
    drain();

    // flush with loads and beats in flight on every path; outputs that left before the registered
    // copy took hold are still compared
    $display("flush at cycle %0d of round %0d", ResetCycle, FlushRound);
    fork
      run_round(FlushRound);
      begin
        repeat (ResetCycle) @(negedge clk);
        load_contexts(FlushRound, 0);
      end
      begin
        repeat (ResetCycle + 3) @(negedge clk);
        stop_traffic = 1'b1;
        check(expected_llr.size() > 0 && expected_soft[0].size() + expected_soft[1].size() > 0,
              "flush with an idle path");
        sch_flush = 1'b1;
        repeat (2) @(negedge clk);
        expected_llr.delete();
        for (int lane = 0; lane < Lanes; lane++) begin
          expected_soft[lane].delete();
          expected_block[lane].delete();
        end
        repeat (PFD_FLUSH_CYCLES - 2) @(negedge clk);
        sch_flush = 1'b0;
        // new input is taken from the second cycle after sch_flush falls
        @(negedge clk);
      end
    join
    stop_traffic = 1'b0;

    // the flush leaves every context at zero gain, and a load and a block after it are exact
    fork
      detector_beat(-1, 0, 0);
      drive_block(1, first_qpsk, int'(context_user(first_qpsk)), 0);
      load_contexts(2, 0);
    join
    drain();
    run_round(2);
    drain();

    check(llr_seen > 0 && soft_seen > 0 && blocks_seen > 0, "no output compared");
    check(qam_llr_seen >= 4 * (Rounds + 1) * Beats, "too few 16-QAM metric beats compared");
    check(qam_soft_seen >= 4 * (Rounds + 1) * Steps, "too few 16-QAM soft values compared");
    check(qam_blocks_seen >= 4 * (Rounds + 1), "too few 16-QAM variances compared");
    check(zero_gain_seen > 0, "no zero-gain context loaded");
    $display(
        "%0d metric beats (%0d 16-QAM), %0d soft values (%0d 16-QAM), %0d blocks (%0d 16-QAM), %0d checks, %0d errors",
        llr_seen, qam_llr_seen, soft_seen, qam_soft_seen, blocks_seen, qam_blocks_seen, checks,
        errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
