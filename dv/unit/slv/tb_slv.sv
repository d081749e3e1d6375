module tb_slv;

  `include "pfd_defs.vh"

  localparam int ClockPeriod = 10;
  localparam int Positions = PFD_N;
  localparam int Latency = PFD_SLV_LATENCY;
  localparam int ParamWords = 4 + PFD_NU;
  localparam int WatchdogCycles = 200000;
  localparam int ErrorsShown = 20;
  localparam int ResetBeat = 517;
  localparam int ResetCycles = 3;
  // the unit's logic leaves reset on the second rising edge after rst_n rises
  localparam int LocalReleaseEdges = 2;
  localparam int FlushBeat = 301;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge of the asynchronous reset before the first clock edge
  initial #1 rst_n = 1'b0;

  // device under test
  logic                     sch_flush = 1'b0;
  logic                     sch_pass_valid = 1'b0;
  logic [    PFD_LOG2N-1:0] sch_pass_pos = '0;
  logic                     sch_pass_first = 1'b0;
  logic                     sch_pass_last = 1'b0;
  logic [  PFD_H_BUS_W-1:0] sch_pass_h = '0;
  logic [       PFD_NU-1:0] sch_pass_users = '0;
  logic [       PFD_NA-1:0] sch_pass_ants = '0;
  logic [     PFD_N0_W-1:0] sch_pass_n0 = '0;
  logic [PFD_VAR_BUS_W-1:0] sch_pass_var = '0;
  logic [  PFD_FLOOR_W-1:0] ctl_pivot_floor = PFD_FLOOR_W'(64);
  wire                      slv_out_valid;
  wire  [    PFD_LOG2N-1:0] slv_out_pos;
  wire  [  PFD_X_BUS_W-1:0] slv_out_x;
  wire  [   PFD_NORM_W-1:0] slv_out_r;
  wire  [              2:0] slv_out_clamps;
  wire                      slv_q0_valid;
  wire  [ PFD_Q0_BUS_W-1:0] slv_q0;

  pfd_slv u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sch_flush      (sch_flush),
      .sch_pass_valid (sch_pass_valid),
      .sch_pass_pos   (sch_pass_pos),
      .sch_pass_first (sch_pass_first),
      .sch_pass_last  (sch_pass_last),
      .sch_pass_h     (sch_pass_h),
      .sch_pass_users (sch_pass_users),
      .sch_pass_ants  (sch_pass_ants),
      .sch_pass_n0    (sch_pass_n0),
      .sch_pass_var   (sch_pass_var),
      .ctl_pivot_floor(ctl_pivot_floor),
      .slv_out_valid  (slv_out_valid),
      .slv_out_pos    (slv_out_pos),
      .slv_out_x      (slv_out_x),
      .slv_out_r      (slv_out_r),
      .slv_out_clamps (slv_out_clamps),
      .slv_q0_valid   (slv_q0_valid),
      .slv_q0         (slv_q0)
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

  // expected beats and gains, each with the cycle it is due
  typedef struct {
    longint                 due;
    string                  name;
    logic [PFD_LOG2N-1:0]   pos;
    logic [PFD_X_BUS_W-1:0] x;
    logic [PFD_NORM_W-1:0]  r;
    logic [2:0]             clamps;
  } beat_t;

  typedef struct {
    longint                  due;
    string                   name;
    logic [PFD_Q0_BUS_W-1:0] q0;
  } gain_t;

  beat_t expected_beats[$];
  gain_t expected_gains[$];
  int beats_seen = 0;
  int gains_seen = 0;
  int clamps_seen = 0;

  function automatic string x_difference(input logic [PFD_X_BUS_W-1:0] got,
                                         input logic [PFD_X_BUS_W-1:0] want);
    for (int index = 0; index < PFD_PAIRS; index++) begin
      if (got[2*PFD_X_W*index+:2*PFD_X_W] !== want[2*PFD_X_W*index+:2*PFD_X_W]) begin
        return $sformatf(
            "x[%0d][%0d] %h, expected %h",
            index / PFD_NA,
            index % PFD_NA,
            got[2*PFD_X_W*index+:2*PFD_X_W],
            want[2*PFD_X_W*index+:2*PFD_X_W]
        );
      end
    end
    return "";
  endfunction

  beat_t want_beat;
  gain_t want_gain;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(slv_out_valid !== 1'b1 && slv_q0_valid !== 1'b1, "valid output during reset");
    end else begin
      if (slv_out_valid) begin
        if (expected_beats.size() == 0) begin
          check(1'b0, $sformatf("output beat at position %0d with none expected", slv_out_pos));
        end else begin
          want_beat = expected_beats.pop_front();
          beats_seen++;
          check(cycle == want_beat.due, $sformatf(
                "%s position %0d: output at cycle %0d, due %0d",
                want_beat.name,
                want_beat.pos,
                cycle,
                want_beat.due
                ));
          check(slv_out_pos === want_beat.pos, $sformatf(
                "%s: position %0d, expected %0d", want_beat.name, slv_out_pos, want_beat.pos));
          check(slv_out_x === want_beat.x, $sformatf(
                "%s position %0d: %s",
                want_beat.name,
                want_beat.pos,
                x_difference(
                    slv_out_x, want_beat.x
                )
                ));
          check(slv_out_r === want_beat.r, $sformatf(
                "%s position %0d: r %0d, expected %0d",
                want_beat.name,
                want_beat.pos,
                slv_out_r,
                want_beat.r
                ));
          check(slv_out_clamps === want_beat.clamps, $sformatf(
                "%s position %0d: clamps %0d, expected %0d",
                want_beat.name,
                want_beat.pos,
                slv_out_clamps,
                want_beat.clamps
                ));
          if (want_beat.clamps != 0) clamps_seen++;
        end
      end
      if (slv_q0_valid) begin
        if (expected_gains.size() == 0) begin
          check(1'b0, "gains with none expected");
        end else begin
          want_gain = expected_gains.pop_front();
          gains_seen++;
          check(cycle == want_gain.due, $sformatf(
                "%s: gains at cycle %0d, due %0d", want_gain.name, cycle, want_gain.due));
          for (int user = 0; user < PFD_NU; user++) begin
            check(slv_q0[PFD_GAIN_W*user+:PFD_GAIN_W] === want_gain.q0[PFD_GAIN_W*user+:PFD_GAIN_W],
                  $sformatf(
                  "%s: q0[%0d] %h, expected %h",
                  want_gain.name,
                  user,
                  slv_q0[PFD_GAIN_W*user+:PFD_GAIN_W],
                  want_gain.q0[PFD_GAIN_W*user+:PFD_GAIN_W]
                  ));
          end
        end
      end
    end
  end

  // the reciprocal alone, as pfd_map uses it, against the formula of the specification
  localparam int RecipLatency = 3;
  localparam int RecipInW = PFD_GAM_W;

  logic recip_valid = 1'b0;
  logic [RecipInW-1:0] recip_d = '0;
  wire recip_out_valid;
  wire [PFD_RECIP_W-1:0] recip_y;
  wire [4:0] recip_e;
  int recips_seen = 0;

  pfd_slv_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (recip_valid),
      .in_d     (recip_d),
      .out_valid(recip_out_valid),
      .out_y    (recip_y),
      .out_e    (recip_e)
  );

  function automatic longint recip_reference(input longint d, output int length);
    longint normalized;
    longint divisor;
    longint seed;
    longint t;
    length = 0;
    while ((d >> length) != 0) length++;
    normalized = d << (RecipInW - length);
    divisor = (longint'(1) << 17) + 1024 * ((normalized >> 10) & 127) + 512;
    seed = ((longint'(1) << 36) + divisor) / (2 * divisor);
    t = (normalized * seed) >> 17;
    return (seed * ((longint'(1) << 19) - t) + (longint'(1) << 17)) >> 18;
  endfunction

  longint recip_due[$];
  longint recip_want[$];
  int recip_length[$];

  // every divisor near a power of two, then random ones
  int recip_step = 0;

  always @(negedge clk) begin
    int length;
    longint d;
    if (!rst_n) begin
      recip_valid = 1'b0;
    end else begin
      if (recip_step < 18 * 64) d = (longint'(1) << (recip_step / 64)) + (recip_step % 64) - 32;
      else d = $urandom_range((1 << RecipInW) - 1, 1);
      if (d < 1) d = 1;
      if (d >= (1 << RecipInW)) d = (1 << RecipInW) - 1;
      recip_step++;
      recip_valid = 1'b1;
      recip_d = d[RecipInW-1:0];
      recip_due.push_back(cycle + RecipLatency);
      recip_want.push_back(recip_reference(d, length));
      recip_length.push_back(length);
    end
  end

  longint recip_due_now;
  longint recip_want_now;
  int recip_length_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      recip_due.delete();
      recip_want.delete();
      recip_length.delete();
    end else if (recip_out_valid) begin
      if (recip_due.size() == 0) begin
        check(1'b0, "reciprocal with none expected");
      end else begin
        recip_due_now = recip_due.pop_front();
        recip_want_now = recip_want.pop_front();
        recip_length_now = recip_length.pop_front();
        recips_seen++;
        check(cycle == recip_due_now, $sformatf(
              "reciprocal at cycle %0d, due %0d", cycle, recip_due_now));
        check(recip_y == recip_want_now[PFD_RECIP_W-1:0] && recip_e == recip_length_now[4:0],
              $sformatf(
              "reciprocal (%0d, %0d), expected (%0d, %0d)",
              recip_y,
              recip_e,
              recip_want_now,
              recip_length_now
              ));
      end
    end
  end

  // vectors of the bit-true model, one folder per case
  logic [31:0] file_params[ParamWords];
  logic [PFD_H_BUS_W-1:0] file_h[Positions];
  logic [PFD_X_BUS_W-1:0] file_x[Positions];
  logic [PFD_NORM_W-1:0] file_r[Positions];
  logic [2:0] file_clamps[Positions];
  logic [PFD_Q0_BUS_W-1:0] file_q0[1];

  task automatic load_case(input string folder);
    $readmemh({folder, "/params.hex"}, file_params);
    $readmemh({folder, "/h.hex"}, file_h);
    $readmemh({folder, "/x.hex"}, file_x);
    $readmemh({folder, "/r.hex"}, file_r);
    $readmemh({folder, "/clamps.hex"}, file_clamps);
    $readmemh({folder, "/q0.hex"}, file_q0);
    if ($isunknown(file_params[0]) || $isunknown(file_q0[0])) $fatal(1, "no vectors in %s", folder);
  endtask

  // one pass of the loaded case; spacing 0 is two cycles, 1 two to five, 2 two with pauses
  task automatic drive_pass(input string name, input int spacing, input int stop_at);
    int gap;
    beat_t beat;
    gain_t gain;
    sch_pass_users = file_params[0][PFD_NU-1:0];
    sch_pass_ants = file_params[1][PFD_NA-1:0];
    sch_pass_n0 = file_params[2][PFD_N0_W-1:0];
    for (int user = 0; user < PFD_NU; user++) begin
      sch_pass_var[PFD_VAR_W*user+:PFD_VAR_W] = file_params[4+user][PFD_VAR_W-1:0];
    end

    // a floor at the minimum is driven as any value up to it
    if (file_params[3] == PFD_FLOOR_MIN)
      ctl_pivot_floor = PFD_FLOOR_W'($urandom_range(PFD_FLOOR_MIN));
    else ctl_pivot_floor = file_params[3][PFD_FLOOR_W-1:0];

    for (int position = 0; position < Positions; position++) begin
      if (position == stop_at) return;
      sch_pass_valid = 1'b1;
      sch_pass_pos = position[PFD_LOG2N-1:0];
      sch_pass_first = (position == 0);
      sch_pass_last = (position == Positions - 1);
      sch_pass_h = file_h[position];
      beat.due = cycle + Latency;
      beat.name = name;
      beat.pos = position[PFD_LOG2N-1:0];
      beat.x = file_x[position];
      beat.r = file_r[position];
      beat.clamps = file_clamps[position];
      expected_beats.push_back(beat);
      if (position == Positions - 1) begin
        gain.due  = beat.due;
        gain.name = name;
        gain.q0   = file_q0[0];
        expected_gains.push_back(gain);
      end
      @(negedge clk);
      sch_pass_valid = 1'b0;
      sch_pass_first = 1'b0;
      sch_pass_last  = 1'b0;
      sch_pass_h     = {PFD_H_BUS_W{1'bx}};
      case (spacing)
        0: gap = 2;
        1: gap = $urandom_range(5, 2);
        default: gap = ($urandom_range(63) == 0) ? $urandom_range(120, 10) : 2;
      endcase
      repeat (gap - 1) @(negedge clk);
    end
  endtask

  string vector_dirs [2];
  string case_names  [$];
  string case_folders[$];

  task automatic read_list(input string dir);
    int list;
    string name;
    list = $fopen({dir, "/cases.txt"}, "r");
    if (list == 0) $fatal(1, "no case list in %s", dir);
    while ($fscanf(
        list, "%s", name
    ) == 1) begin
      case_names.push_back(name);
      case_folders.push_back({dir, "/", name});
    end
    $fclose(list);
  endtask

  task automatic drain();
    repeat (Latency + 8) @(negedge clk);
    check(expected_beats.size() == 0, $sformatf("%0d beats never came", expected_beats.size()));
    check(expected_gains.size() == 0, $sformatf("%0d gains never came", expected_gains.size()));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("vectors=%s", vector_dirs[0])) vector_dirs[0] = "build/sim/slv-vectors";
    if (!$value$plusargs("vectors_extra=%s", vector_dirs[1])) vector_dirs[1] = "";
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    read_list(vector_dirs[0]);
    if (vector_dirs[1] != "") read_list(vector_dirs[1]);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (LocalReleaseEdges) @(negedge clk);

    // every case as one pass; some passes follow the previous one at once
    foreach (case_names[index]) begin
      load_case(case_folders[index]);
      $display("pass %0d: %s, spacing %0d", index, case_names[index], index % 3);
      drive_pass(case_names[index], index % 3, Positions);
      if (index % 2 == 1) repeat ($urandom_range(40)) @(negedge clk);
    end
    drain();

    // flush in mid-pass, then a pass from the first cycle in which the unit takes work; beats
    // still in flight are dropped once the registered copy of sch_flush has taken hold
    load_case(case_folders[2]);
    drive_pass({case_names[2], " before flush"}, 1, FlushBeat);
    repeat (FlushBeat % 7) @(negedge clk);
    check(expected_beats.size() > 0, "flush with no beat in flight");
    sch_flush = 1'b1;
    repeat (2) @(negedge clk);
    expected_beats.delete();
    expected_gains.delete();
    repeat (PFD_FLUSH_CYCLES - 2) @(negedge clk);
    sch_flush = 1'b0;
    @(negedge clk);
    load_case(case_folders[3]);
    drive_pass({case_names[3], " after flush"}, 0, Positions);
    drain();

    // reset in mid-pass, then a pass from the first cycle after the unit leaves reset
    load_case(case_folders[0]);
    drive_pass({case_names[0], " before reset"}, 0, ResetBeat);
    repeat (ResetBeat % 7) @(negedge clk);
    rst_n = 1'b0;
    expected_beats.delete();
    expected_gains.delete();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (LocalReleaseEdges) @(negedge clk);
    load_case(case_folders[1]);
    drive_pass({case_names[1], " after reset"}, 0, Positions);
    drain();

    check(beats_seen > 0 && gains_seen > 0, "no output compared");
    check(clamps_seen > 0, "no clamped pivot seen");
    check(recips_seen > 18 * 64, "too few reciprocals compared");
    $display("%0d beats, %0d gains, %0d beats with clamps, %0d reciprocals, %0d checks, %0d errors",
             beats_seen, gains_seen, clamps_seen, recips_seen, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
