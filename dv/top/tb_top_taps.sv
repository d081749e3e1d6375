module tb_top_taps #(
    parameter int XBusWidth   = 1792,
    parameter int YBusWidth   = 384,
    parameter int Q0BusWidth  = 192,
    parameter int VarBusWidth = 128,
    parameter int ShBusWidth  = 40,
    parameter int PairWidth   = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sch_fwd_start,
    input logic                   sch_fwd_src,
    input logic [            1:0] sch_fwd_ant,
    input logic [            3:0] sch_fwd_shift,
    input logic                   fft_fwd_valid,
    input logic [            8:0] fft_fwd_addr,
    input logic [  PairWidth-1:0] fft_fwd_data,
    input logic                   fft_fwd_last,
    input logic                   sch_pass_valid,
    input logic [            9:0] sch_pass_pos,
    input logic                   sch_pass_first,
    input logic                   sch_pass_last,
    input logic [            7:0] sch_pass_users,
    input logic [            3:0] sch_pass_ants,
    input logic [VarBusWidth-1:0] sch_pass_var,
    input logic [            7:0] sch_pass_fb,
    input logic [            3:0] sch_pass_s,
    input logic [           31:0] sch_pass_sv,
    input logic                   slv_out_valid,
    input logic [            9:0] slv_out_pos,
    input logic [  XBusWidth-1:0] slv_out_x,
    input logic [            5:0] slv_out_r,
    input logic [            2:0] slv_out_clamps,
    input logic                   slv_q0_valid,
    input logic [ Q0BusWidth-1:0] slv_q0,
    input logic                   ic_y_valid,
    input logic [            9:0] ic_y_pos,
    input logic [  YBusWidth-1:0] ic_y_data,
    input logic                   ic_sh_valid,
    input logic [ ShBusWidth-1:0] ic_sh,
    input logic                   fft_inv_valid,
    input logic [            8:0] fft_inv_addr,
    input logic [  PairWidth-1:0] fft_inv_data,
    input logic                   fft_inv_last,
    input logic [            1:0] fft_inv_sat,
    input logic                   ic_tz_valid,
    input logic [            8:0] ic_tz_addr,
    input logic [            2:0] ic_tz_user,
    input logic [  PairWidth-1:0] ic_tz_data,
    input logic                   ic_tz_last,
    input logic                   map_llr_valid,
    input logic [            8:0] map_llr_addr,
    input logic [            2:0] map_llr_user,
    input logic [           31:0] map_llr_data,
    input logic                   map_llr_last,
    input logic [            1:0] ilv_dec_valid,
    input logic [            1:0] ilv_dec_ready,
    input logic [           31:0] ilv_dec_data,
    input logic [            1:0] ilv_dec_first,
    input logic [            1:0] ilv_dec_last,
    input logic [            5:0] ilv_dec_user,
    input logic [            1:0] dec_ext_valid,
    input logic [           19:0] dec_ext_step,
    input logic [           31:0] dec_ext_data,
    input logic [          319:0] dec_app_data,
    input logic [            5:0] dec_ext_user,
    input logic [            1:0] dec_ext_last,
    input logic [            1:0] dec_done_valid,
    input logic [            5:0] dec_done_user,
    input logic [            1:0] dec_done_crc,
    input logic [            1:0] map_sv_valid,
    input logic [           19:0] map_sv_step,
    input logic [           63:0] map_sv_data,
    input logic [            1:0] map_var_valid,
    input logic [            5:0] map_var_user,
    input logic [           31:0] map_var,
    input logic [           31:0] map_sv_peak,
    input logic                   sch_gather_start,
    input logic [            2:0] sch_gather_user,
    input logic                   ilv_gather_valid,
    input logic [            8:0] ilv_gather_addr,
    input logic [  PairWidth-1:0] ilv_gather_data,
    input logic                   ilv_gather_last,
    input logic                   sch_job_take,
    input logic                   sch_bind_valid,
    input logic                   sch_bind_slot,
    input logic [           15:0] sch_bind_block,
    input logic                   fft_rx_done,
    input logic                   fft_rx_slot,
    input logic [            3:0] fft_rx_code,
    input logic                   sch_slot_release,
    input logic                   sch_slot_release_slot,
    input logic                   sch_inv_valid,
    input logic                   sch_inv_last,
    input logic                   sch_assign_valid,
    input logic                   ilv_assign_ready,
    input logic                   sch_ctx_valid,
    input logic                   sch_tz_valid,
    input logic                   sch_retire_valid,
    input logic [            3:0] sch_retire_code,
    input logic [           31:0] sch_retire_cycles
);

  localparam int Users = 8;
  localparam int Antennas = 4;
  localparam int Beats = 512;
  localparam int Positions = 1024;
  localparam int CodeBits = 2048;
  localparam int MaxJobs = 64;
  localparam int MaxIterations = 8;
  localparam int PrintLimit = 4;
  localparam int AppWidth = 160;

  // tap streams
  localparam int TapR = 0;
  localparam int TapShift = 1;
  localparam int TapPassSetup = 2;
  localparam int TapX = 3;
  localparam int TapNorm = 4;
  localparam int TapClamps = 5;
  localparam int TapQ0 = 6;
  localparam int TapY = 7;
  localparam int TapYZero = 8;
  localparam int TapSh = 9;
  localparam int TapZ = 10;
  localparam int TapZt = 11;
  localparam int TapLlr = 12;
  localparam int TapDecIn = 13;
  localparam int TapExt = 14;
  localparam int TapSoft = 15;
  localparam int TapVar = 16;
  localparam int TapCrc = 17;
  localparam int TapGather = 18;
  localparam int TapVbar = 19;
  localparam int TapOrder = 20;
  localparam int TapRetire = 21;
  localparam int TapApp = 22;
  localparam int Taps = 23;

  string tap_name[Taps] = '{
      "R spectrum (fft_fwd_data)",
      "input shift (sch_fwd_shift, sch_pass_s)",
      "pass setup (sch_pass_users/ants/var/sv/fb)",
      "solver x (slv_out_x)",
      "solver r (slv_out_r)",
      "solver clamps (slv_out_clamps)",
      "gain q0 (slv_q0)",
      "combiner Y (ic_y_data)",
      "inactive Y zero (ic_y_data)",
      "inverse shift sh (ic_sh)",
      "inverse output z (fft_inv_data, fft_inv_sat)",
      "detector output zt (ic_tz_data)",
      "channel LLRs (map_llr_data)",
      "deinterleaved LLRs (ilv_dec_data)",
      "extrinsic values (dec_ext_data)",
      "soft values (map_sv_data)",
      "variance and peak (map_var, map_sv_peak)",
      "CRC result (dec_done_crc)",
      "gather (ilv_gather_data)",
      "soft spectrum Vbar (fft_fwd_data)",
      "stream framing and order",
      "retirement (sch_retire_*)",
      "a posteriori values (dec_app_data)"
  };

  int tap_checks[Taps];
  int tap_errors[Taps];
  int tap_first[Taps];
  int tap_expected[Taps];
  int errors = 0;
  int cycle = 0;

  bit enabled = 1'b0;
  string vector_dir;

  // jobs of the case
  int job_count = 0;
  int job_tag[MaxJobs];
  int job_users[MaxJobs];
  int job_antennas[MaxJobs];
  bit job_taps[MaxJobs];
  bit job_abort[MaxJobs];
  int job_iterations[MaxJobs];
  logic [7:0] job_modes[MaxJobs];
  logic [7:0] job_iteration_users[MaxJobs][MaxIterations+1];

  // the job whose blocks the engines work on
  int current = -1;
  int current_tag = -1;
  bit skip = 1'b0;
  int antennas_left = 0;
  int ext_beats_of_job = 0;

  // retirements in order
  int retire_count = 0;
  int retire_cycle[MaxJobs];
  int retire_value[MaxJobs];
  int retire_code[MaxJobs];

  function automatic bit tally(input int tap, input bit ok);
    tap_checks[tap]++;
    if (ok) return 1'b0;
    tap_errors[tap]++;
    errors++;
    if (tap_errors[tap] == 1) tap_first[tap] = cycle;
    return tap_errors[tap] <= PrintLimit;
  endfunction

  function automatic bit file_exists(input string path);
    int fd = $fopen(path, "r");
    if (fd != 0) $fclose(fd);
    return fd != 0;
  endfunction

  function automatic string job_path(input int job);
    return $sformatf("%s/taps/job%02x", vector_dir, job_tag[job] % 256);
  endfunction

  function automatic string iteration_path(input int iteration, input string name);
    return $sformatf("%s/iter%0d/%s", job_path(current), iteration, name);
  endfunction

  function automatic string user_path(input int iteration, input int user, input string name);
    return $sformatf("%s/iter%0d/user%0d/%s", job_path(current), iteration, user, name);
  endfunction

  function automatic int popcount(input logic [7:0] value);
    int count = 0;
    for (int bit_index = 0; bit_index < 8; bit_index++) count += int'(value[bit_index]);
    return count;
  endfunction

  // user modes of each pushed job, from the descriptor writes in regs.txt (DESC2 to DESC5, PUSH)
  task automatic load_modes();
    string line;
    string kind;
    int fd;
    int pushed = 0;
    logic [11:0] address;
    logic [31:0] data;
    logic [7:0] modes = 8'd0;
    fd = $fopen({vector_dir, "/regs.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s %h %h", kind, address, data) != 3 || kind != "W") continue;
      if (address >= 12'h028 && address <= 12'h034) begin
        modes[2*((address-12'h028)/4)]   = data[8];
        modes[2*((address-12'h028)/4)+1] = data[24];
      end
      if (address == 12'h038 && pushed < MaxJobs) begin
        job_modes[pushed] = modes;
        pushed++;
      end
    end
    $fclose(fd);
  endtask

  function automatic bit qam_user(input int user);
    return current >= 0 && job_modes[current][user];
  endfunction

  // job list and expected totals
  task automatic load_jobs();
    string line;
    string inject;
    int fd;
    int tag;
    int number;
    int users;
    int antennas;
    int prefix;
    if (!$value$plusargs("vectors=%s", vector_dir)) return;
    for (int job = 0; job < MaxJobs; job++) job_modes[job] = 8'd0;
    load_modes();
    fd = $fopen({vector_dir, "/jobs.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line, "%h %h %h %h %h %s", tag, number, users, antennas, prefix, inject
          ) != 6) begin
        continue;
      end
      job_tag[job_count] = tag;
      job_users[job_count] = users;
      job_antennas[job_count] = antennas;
      job_abort[job_count] = inject == "abort";
      job_iterations[job_count] = 0;
      current = job_count;
      job_taps[job_count] = file_exists({job_path(job_count), "/shift.hex"});
      if (job_taps[job_count]) begin
        for (int iteration = 1; iteration <= MaxIterations; iteration++) begin
          job_iteration_users[job_count][iteration] = 8'd0;
          if (!file_exists(iteration_path(iteration, "q0.hex"))) break;
          job_iterations[job_count] = iteration;
          for (int user = 0; user < Users; user++) begin
            if (file_exists(user_path(iteration, user, "z.hex"))) begin
              job_iteration_users[job_count][iteration][user] = 1'b1;
            end
          end
        end
      end
      if (job_taps[job_count] && !job_abort[job_count]) begin
        tap_expected[TapR] += Beats * popcount(8'(antennas));
        for (int iteration = 1; iteration <= job_iterations[job_count]; iteration++) begin
          int running = popcount(job_iteration_users[job_count][iteration]);
          tap_expected[TapPassSetup] += 1;
          tap_expected[TapX] += Positions;
          tap_expected[TapNorm] += Positions;
          tap_expected[TapClamps] += Positions;
          tap_expected[TapQ0] += 1;
          tap_expected[TapY] += Positions * running;
          tap_expected[TapSh] += running;
          tap_expected[TapZ] += Beats * running;
          tap_expected[TapZt] += Beats * running;
          tap_expected[TapLlr] += Beats * running;
          tap_expected[TapDecIn] += Positions * running;
          tap_expected[TapExt] += Positions * running;
          tap_expected[TapApp] += Positions * running;
          tap_expected[TapSoft] += Positions * running;
          tap_expected[TapVar] += running;
        end
      end
      job_count++;
    end
    $fclose(fd);
    current = -1;
    enabled = job_count > 0;
  endtask

  initial begin
    for (int tap = 0; tap < Taps; tap++) begin
      tap_checks[tap] = 0;
      tap_errors[tap] = 0;
      tap_first[tap] = 0;
      tap_expected[tap] = 0;
    end
    load_jobs();
  end

  // expected values of the current job
  logic [PairWidth-1:0] r_expected[Antennas][Beats];
  logic [3:0] shift_expected;
  int inverse_user[$];
  int inverse_iteration[$];
  int inverse_index;

  // per user and iteration; the marker holds the loaded iteration, minus it when the file is missing
  logic [63:0] z_expected[Users][Beats];
  logic [1:0] zsat_expected[Users][Beats];
  int z_loaded[Users];
  logic [63:0] zt_expected[Users][Beats];
  int zt_loaded[Users];
  logic [31:0] llr_expected[Users][Beats];
  int llr_loaded[Users];
  logic [7:0] code_expected[Users][CodeBits];
  int code_loaded[Users];
  logic [7:0] ext_expected[Users][CodeBits];
  int ext_loaded[Users];
  logic [AppWidth-1:0] app_expected[Users][Positions];
  int app_loaded[Users];
  logic [15:0] soft_expected[Users][CodeBits];
  int soft_loaded[Users];
  logic [15:0] var_expected[Users];
  logic [15:0] peak_expected[Users];
  int var_loaded[Users];
  logic crc_expected[Users];
  bit crc_zero_gain[Users];
  int crc_loaded[Users];
  logic [63:0] gather_expected[Users][Beats];
  int gather_loaded[Users];
  logic [63:0] vbar_expected[Users][Beats];
  int vbar_loaded[Users];

  // pass of the current job
  int pass_iteration = 0;
  int pass_beats = 0;
  int pass_previous_cycle = 0;
  logic [XBusWidth-1:0] x_expected[Positions];
  logic [5:0] norm_expected[Positions];
  logic [2:0] clamps_expected[Positions];
  logic [Q0BusWidth-1:0] q0_expected;
  logic [ShBusWidth-1:0] sh_expected;
  logic [47:0] y_expected[Users][Positions];
  logic [7:0] pass_running;

  // progress per user within the job
  int zt_done[Users];
  int llr_done[Users];
  int dec_in_done[Users];
  int ext_done[Users];
  int var_done[Users];
  int crc_done[Users];
  int dec_step[2];
  int ext_beats[2];
  int soft_pending[2][$];

  // forward transforms in start order, and gathers in start order
  int forward_source[$];
  int forward_antenna[$];
  int gather_user[$];
  int gather_iteration[$];
  int gather_read = 0;
  int forward_soft_read = 0;

  task automatic start_job(input int job);
    logic [PairWidth-1:0] beats64[Beats];
    logic [3:0] value[1];
    current = job;
    current_tag = job_tag[job];
    skip = job_abort[job];
    antennas_left = popcount(8'(job_antennas[job]));
    ext_beats_of_job = 0;
    pass_iteration = 0;
    inverse_user.delete();
    inverse_iteration.delete();
    inverse_index = 0;
    gather_user.delete();
    gather_iteration.delete();
    gather_read = 0;
    forward_soft_read = 0;
    forward_source.delete();
    forward_antenna.delete();
    for (int user = 0; user < Users; user++) begin
      z_loaded[user] = 0;
      zt_loaded[user] = 0;
      llr_loaded[user] = 0;
      code_loaded[user] = 0;
      ext_loaded[user] = 0;
      app_loaded[user] = 0;
      soft_loaded[user] = 0;
      var_loaded[user] = 0;
      crc_loaded[user] = 0;
      gather_loaded[user] = 0;
      vbar_loaded[user] = 0;
      zt_done[user] = 0;
      llr_done[user] = 0;
      dec_in_done[user] = 0;
      ext_done[user] = 0;
      var_done[user] = 0;
      crc_done[user] = 0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      dec_step[lane]  = 0;
      ext_beats[lane] = 0;
      soft_pending[lane].delete();
    end
    for (int antenna = 0; antenna < Antennas; antenna++) begin
      if (job_antennas[job][antenna]) begin
        $readmemh($sformatf("%s/r_ant%0d.hex", job_path(job), antenna), beats64);
        r_expected[antenna] = beats64;
      end
    end
    $readmemh({job_path(job), "/shift.hex"}, value);
    shift_expected = value[0];
    for (int iteration = 1; iteration <= job_iterations[job]; iteration++) begin
      for (int user = 0; user < Users; user++) begin
        if (job_iteration_users[job][iteration][user]) begin
          inverse_user.push_back(user);
          inverse_iteration.push_back(iteration);
        end
      end
    end
    $display("%0d taps: job %0d (tag %02x) starts its front transform, %0d iterations in the model",
             cycle, job, job_tag[job], job_iterations[job]);
    if (skip)
      $display(
          "%0d taps: job tag %02x is aborted while it decodes, so its taps are not compared",
          cycle,
          job_tag[job]
      );
  endtask

  task automatic next_job();
    int job = current + 1;
    while (job < job_count && !job_taps[job]) job++;
    if (job >= job_count) begin
      if (tally(TapOrder, 1'b0)) begin
        $display("ERROR %0d taps: a front transform starts and no further job has taps", cycle);
      end
      skip = 1'b1;
      return;
    end
    start_job(job);
  endtask

  // the job in flight ends without the rest of its streams, as a flushed job does, so the next
  // front transform belongs to the next job
  task automatic drop_job();
    antennas_left = 0;
    skip = 1'b1;
    $display("%0d taps: job tag %02x is flushed, its taps end", cycle, current_tag);
  endtask

  task automatic load_pass(input int iteration);
    logic [XBusWidth-1:0] x_file[Positions];
    logic [5:0] norm_file[Positions];
    logic [2:0] clamps_file[Positions];
    logic [Q0BusWidth-1:0] q0_file[1];
    logic [ShBusWidth-1:0] sh_file[1];
    logic [47:0] y_file[Positions];
    $readmemh(iteration_path(iteration, "x.hex"), x_file);
    $readmemh(iteration_path(iteration, "r.hex"), norm_file);
    $readmemh(iteration_path(iteration, "clamps.hex"), clamps_file);
    $readmemh(iteration_path(iteration, "q0.hex"), q0_file);
    $readmemh(iteration_path(iteration, "sh.hex"), sh_file);
    x_expected = x_file;
    norm_expected = norm_file;
    clamps_expected = clamps_file;
    q0_expected = q0_file[0];
    sh_expected = sh_file[0];
    pass_running = job_iteration_users[current][iteration];
    for (int user = 0; user < Users; user++) begin
      if (pass_running[user]) begin
        $readmemh(user_path(iteration, user, "y.hex"), y_file);
        y_expected[user] = y_file;
      end
    end
  endtask

  task automatic check_pass_setup(input int iteration);
    logic [VarBusWidth-1:0] var_file[1];
    logic [31:0] sv_file[1];
    logic [7:0] fb_file[1];
    $readmemh(iteration_path(iteration, "var.hex"), var_file);
    $readmemh(iteration_path(iteration, "sv.hex"), sv_file);
    $readmemh(iteration_path(iteration, "fb.hex"), fb_file);
    if (tally(
            TapPassSetup,
            sch_pass_users === 8'(job_users[current]) &&
              sch_pass_ants === 4'(job_antennas[current]) && sch_pass_var === var_file[0] &&
              sch_pass_sv === sv_file[0] && sch_pass_fb === fb_file[0]
        )) begin
      $display(
          "ERROR %0d taps: pass %0d setup users %h ants %h var %h sv %h fb %h, expected %h %h %h %h %h",
          cycle, iteration, sch_pass_users, sch_pass_ants, sch_pass_var, sch_pass_sv, sch_pass_fb,
          8'(job_users[current]), 4'(job_antennas[current]), var_file[0], sv_file[0], fb_file[0]);
    end
    if (tally(TapShift, sch_pass_s === shift_expected)) begin
      $display("ERROR %0d taps: pass %0d sch_pass_s %0d, expected %0d", cycle, iteration,
               sch_pass_s, shift_expected);
    end
  endtask

  // loaders of per-user files, true when the file exists
  function automatic bit missing_once(input int tap, input int user, input int iteration,
                                      inout int marker);
    if (marker == -iteration) return 1'b1;
    marker = -iteration;
    if (tally(tap, 1'b0)) begin
      $display("ERROR %0d taps: %s of user %0d in iteration %0d, which the model does not have",
               cycle, tap_name[tap], user, iteration);
    end
    return 1'b1;
  endfunction

  task automatic load_z(input int user, input int iteration, output bit ok);
    logic [63:0] data [Beats];
    logic [ 1:0] flags[Beats];
    ok = 1'b1;
    if (z_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "z.hex"))) begin
      ok = !missing_once(TapZ, user, iteration, z_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "z.hex"), data);
    $readmemh(user_path(iteration, user, "zsat.hex"), flags);
    z_expected[user] = data;
    zsat_expected[user] = flags;
    z_loaded[user] = iteration;
  endtask

  task automatic load_zt(input int user, input int iteration, output bit ok);
    logic [63:0] data[Beats];
    ok = 1'b1;
    if (zt_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "zt.hex"))) begin
      ok = !missing_once(TapZt, user, iteration, zt_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "zt.hex"), data);
    zt_expected[user] = data;
    zt_loaded[user]   = iteration;
  endtask

  task automatic load_llr(input int user, input int iteration, output bit ok);
    logic [31:0] data[Beats];
    ok = 1'b1;
    if (llr_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "llr.hex"))) begin
      ok = !missing_once(TapLlr, user, iteration, llr_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "llr.hex"), data);
    llr_expected[user] = data;
    llr_loaded[user]   = iteration;
  endtask

  // a 16-QAM step holds MI and MQ of its code symbol, kept here as the two values of the step
  task automatic load_code(input int user, input int iteration, output bit ok);
    logic [7:0] data[CodeBits];
    logic [15:0] symbols[Positions];
    ok = 1'b1;
    if (code_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "llr_code.hex"))) begin
      ok = !missing_once(TapDecIn, user, iteration, code_loaded[user]);
      return;
    end
    if (qam_user(user)) begin
      $readmemh(user_path(iteration, user, "llr_code.hex"), symbols);
      for (int step = 0; step < Positions; step++) begin
        {data[2*step+1], data[2*step]} = symbols[step];
      end
    end else begin
      $readmemh(user_path(iteration, user, "llr_code.hex"), data);
    end
    code_expected[user] = data;
    code_loaded[user]   = iteration;
  endtask

  task automatic load_ext(input int user, input int iteration, output bit ok);
    logic [7:0] data[CodeBits];
    ok = 1'b1;
    if (ext_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "ext.hex"))) begin
      ok = !missing_once(TapExt, user, iteration, ext_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "ext.hex"), data);
    ext_expected[user] = data;
    ext_loaded[user]   = iteration;
  endtask

  task automatic load_app(input int user, input int iteration, output bit ok);
    logic [AppWidth-1:0] data[Positions];
    ok = 1'b1;
    if (app_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "app.hex"))) begin
      ok = !missing_once(TapApp, user, iteration, app_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "app.hex"), data);
    app_expected[user] = data;
    app_loaded[user]   = iteration;
  endtask

  // a 16-QAM step holds the soft symbol {im, re} of its code symbol
  task automatic load_soft(input int user, input int iteration, output bit ok);
    logic [15:0] data[CodeBits];
    logic [31:0] symbols[Positions];
    ok = 1'b1;
    if (soft_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "soft.hex"))) begin
      ok = !missing_once(TapSoft, user, iteration, soft_loaded[user]);
      return;
    end
    if (qam_user(user)) begin
      $readmemh(user_path(iteration, user, "soft.hex"), symbols);
      for (int step = 0; step < Positions; step++) begin
        {data[2*step+1], data[2*step]} = symbols[step];
      end
    end else begin
      $readmemh(user_path(iteration, user, "soft.hex"), data);
    end
    soft_expected[user] = data;
    soft_loaded[user]   = iteration;
  endtask

  task automatic load_var(input int user, input int iteration, output bit ok);
    logic [15:0] value[1];
    ok = 1'b1;
    if (var_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "var_next.hex"))) begin
      ok = !missing_once(TapVar, user, iteration, var_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "var_next.hex"), value);
    var_expected[user] = value[0];
    $readmemh(user_path(iteration, user, "soft_peak.hex"), value);
    peak_expected[user] = value[0];
    var_loaded[user] = iteration;
  endtask

  // dec_done_crc is the register check alone, so a user with zero gain is not compared
  task automatic load_crc(input int user, input int iteration, output bit ok);
    logic value[1];
    logic [Q0BusWidth-1:0] gains[1];
    ok = 1'b1;
    if (crc_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "crc.hex"))) begin
      ok = !missing_once(TapCrc, user, iteration, crc_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "crc.hex"), value);
    $readmemh(iteration_path(iteration, "q0.hex"), gains);
    crc_expected[user] = value[0];
    crc_zero_gain[user] = ((gains[0] >> (user * Q0BusWidth / Users)) &
                           ((Q0BusWidth'(1) << (Q0BusWidth / Users)) - 1)) == 0;
    crc_loaded[user] = iteration;
  endtask

  task automatic load_gather(input int user, input int iteration, output bit ok);
    logic [63:0] data[Beats];
    ok = 1'b1;
    if (gather_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "gather.hex"))) begin
      ok = !missing_once(TapGather, user, iteration, gather_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "gather.hex"), data);
    gather_expected[user] = data;
    gather_loaded[user]   = iteration;
  endtask

  task automatic load_vbar(input int user, input int iteration, output bit ok);
    logic [63:0] data[Beats];
    ok = 1'b1;
    if (vbar_loaded[user] == iteration) return;
    if (!file_exists(user_path(iteration, user, "vbar_spectrum.hex"))) begin
      ok = !missing_once(TapVbar, user, iteration, vbar_loaded[user]);
      return;
    end
    $readmemh(user_path(iteration, user, "vbar_spectrum.hex"), data);
    vbar_expected[user] = data;
    vbar_loaded[user]   = iteration;
  endtask

  // first differing field of two buses, for messages
  function automatic string first_x_difference(input logic [XBusWidth-1:0] seen,
                                               input logic [XBusWidth-1:0] expected);
    for (int pair = 0; pair < XBusWidth / 56; pair++) begin
      if (seen[56*pair+:56] !== expected[56*pair+:56]) begin
        return $sformatf(
            "x[user %0d][antenna %0d] %h, expected %h (first of the bus)",
            pair / 4,
            pair % 4,
            seen[56*pair+:56],
            expected[56*pair+:56]
        );
      end
    end
    return "no difference";
  endfunction

  // a reset forgets the job in flight and restarts the counts of compared values
  bit reset_seen = 1'b0;

  task automatic reset_state();
    current = -1;
    current_tag = -1;
    skip = 1'b0;
    antennas_left = 0;
    ext_beats_of_job = 0;
    pass_iteration = 0;
    forward_source.delete();
    forward_antenna.delete();
    gather_user.delete();
    gather_iteration.delete();
    gather_read = 0;
    forward_soft_read = 0;
    retire_count = 0;
    for (int tap = 0; tap < Taps; tap++) tap_checks[tap] = 0;
  endtask

  // the monitor works on the values before each edge
  always @(posedge clk) begin
    bit ok;
    int user;
    int iteration;
    int step;
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (!reset_seen) reset_state();
      reset_seen = 1'b1;
    end
    if (enabled && rst_n) begin
      reset_seen = 1'b0;

      // forward engine output
      if (fft_fwd_valid) begin
        if (forward_source.size() == 0) begin
          if (tally(TapOrder, 1'b0)) begin
            $display("ERROR %0d taps: fft_fwd_valid with no forward transform started", cycle);
          end
        end else if (!skip && current >= 0 && forward_source[0] == 0) begin
          if (tally(TapR, fft_fwd_data === r_expected[forward_antenna[0]][fft_fwd_addr])) begin
            $display("ERROR %0d taps: R of antenna %0d beat %0d is %h, expected %h", cycle,
                     forward_antenna[0], fft_fwd_addr, fft_fwd_data,
                     r_expected[forward_antenna[0]][fft_fwd_addr]);
          end
        end else if (!skip && current >= 0) begin
          if (forward_soft_read >= gather_user.size()) begin
            if (tally(TapVbar, 1'b0)) begin
              $display("ERROR %0d taps: soft-symbol transform output with no gather before it",
                       cycle);
            end
          end else begin
            user = gather_user[forward_soft_read];
            iteration = gather_iteration[forward_soft_read];
            load_vbar(user, iteration, ok);
            if (ok && tally(TapVbar, fft_fwd_data === vbar_expected[user][fft_fwd_addr])) begin
              $display("ERROR %0d taps: Vbar of user %0d iteration %0d beat %0d is %h, expected %h",
                       cycle, user, iteration, fft_fwd_addr, fft_fwd_data,
                       vbar_expected[user][fft_fwd_addr]);
            end
          end
        end
        if (fft_fwd_last && forward_source.size() > 0) begin
          if (forward_source[0] == 1) forward_soft_read++;
          void'(forward_source.pop_front());
          void'(forward_antenna.pop_front());
        end
      end

      // frequency pass
      if (sch_pass_valid && current >= 0) begin
        if (sch_pass_first) begin
          pass_iteration++;
          pass_beats = 0;
          if (pass_iteration > job_iterations[current]) begin
            if (!skip && tally(TapOrder, 1'b0)) begin
              $display("ERROR %0d taps: pass %0d of job tag %02x, the model has %0d iterations",
                       cycle, pass_iteration, job_tag[current], job_iterations[current]);
            end
          end else if (!skip) begin
            load_pass(pass_iteration);
            check_pass_setup(pass_iteration);
          end
        end else if (pass_beats > 0 && cycle - pass_previous_cycle < 2) begin
          if (tally(TapOrder, 1'b0)) begin
            $display("ERROR %0d taps: pass beats %0d cycle apart", cycle,
                     cycle - pass_previous_cycle);
          end
        end
        if (tally(TapOrder, int'(sch_pass_pos) == pass_beats)) begin
          $display("ERROR %0d taps: pass beat %0d carries position %0d", cycle, pass_beats,
                   sch_pass_pos);
        end
        pass_beats++;
        pass_previous_cycle = cycle;
        if (sch_pass_last) begin
          if (tally(TapOrder, pass_beats == Positions)) begin
            $display("ERROR %0d taps: pass %0d has %0d beats", cycle, pass_iteration, pass_beats);
          end
        end
      end

      // solver output
      if (slv_out_valid && !skip && current >= 0 && pass_iteration >= 1 &&
          pass_iteration <= job_iterations[current]) begin
        if (tally(TapX, slv_out_x === x_expected[slv_out_pos])) begin
          $display("ERROR %0d taps: iteration %0d position %0d: %s", cycle, pass_iteration,
                   slv_out_pos, first_x_difference(slv_out_x, x_expected[slv_out_pos]));
        end
        if (tally(TapNorm, slv_out_r === norm_expected[slv_out_pos])) begin
          $display("ERROR %0d taps: iteration %0d position %0d: r %0d, expected %0d", cycle,
                   pass_iteration, slv_out_pos, slv_out_r, norm_expected[slv_out_pos]);
        end
        if (tally(TapClamps, slv_out_clamps === clamps_expected[slv_out_pos])) begin
          $display("ERROR %0d taps: iteration %0d position %0d: clamps %0d, expected %0d", cycle,
                   pass_iteration, slv_out_pos, slv_out_clamps, clamps_expected[slv_out_pos]);
        end
      end
      if (slv_q0_valid && !skip && current >= 0 && pass_iteration >= 1 &&
          pass_iteration <= job_iterations[current]) begin
        if (tally(TapQ0, slv_q0 === q0_expected)) begin
          $display("ERROR %0d taps: iteration %0d q0 %h, expected %h", cycle, pass_iteration,
                   slv_q0, q0_expected);
        end
      end

      // combiner
      if (ic_y_valid && !skip && current >= 0 && pass_iteration >= 1 &&
          pass_iteration <= job_iterations[current]) begin
        for (int u = 0; u < Users; u++) begin
          if (pass_running[u]) begin
            if (tally(TapY, ic_y_data[48*u+:48] === y_expected[u][ic_y_pos])) begin
              $display("ERROR %0d taps: iteration %0d user %0d position %0d: Y %h, expected %h",
                       cycle, pass_iteration, u, ic_y_pos, ic_y_data[48*u+:48],
                       y_expected[u][ic_y_pos]);
            end
          end else if (!job_users[current][u]) begin
            if (tally(TapYZero, ic_y_data[48*u+:48] === 48'd0)) begin
              $display("ERROR %0d taps: inactive user %0d position %0d: Y %h, expected zero",
                       cycle, u, ic_y_pos, ic_y_data[48*u+:48]);
            end
          end
        end
      end
      if (ic_sh_valid && !skip && current >= 0 && pass_iteration >= 1 &&
          pass_iteration <= job_iterations[current]) begin
        for (int u = 0; u < Users; u++) begin
          if (pass_running[u]) begin
            if (tally(TapSh, ic_sh[5*u+:5] === sh_expected[5*u+:5])) begin
              $display("ERROR %0d taps: iteration %0d user %0d: sh %0d, expected %0d", cycle,
                       pass_iteration, u, ic_sh[5*u+:5], sh_expected[5*u+:5]);
            end
          end
        end
      end

      // inverse engine, users in order
      if (fft_inv_valid && !skip && current >= 0) begin
        if (inverse_index >= inverse_user.size()) begin
          if (tally(TapZ, 1'b0)) begin
            $display("ERROR %0d taps: inverse output beyond the %0d transforms of the model",
                     cycle, inverse_user.size());
          end
        end else begin
          user = inverse_user[inverse_index];
          iteration = inverse_iteration[inverse_index];
          load_z(user, iteration, ok);
          if (ok && tally(
                  TapZ,
                  fft_inv_data === z_expected[user][fft_inv_addr] &&
                          fft_inv_sat === zsat_expected[user][fft_inv_addr]
              )) begin
            $display("ERROR %0d taps: iteration %0d user %0d beat %0d: z %h sat %b, expected %h %b",
                     cycle, iteration, user, fft_inv_addr, fft_inv_data, fft_inv_sat,
                     z_expected[user][fft_inv_addr], zsat_expected[user][fft_inv_addr]);
          end
          if (fft_inv_last) inverse_index++;
        end
      end

      // bias
      if (ic_tz_valid && !skip && current >= 0) begin
        user = int'(ic_tz_user);
        iteration = zt_done[user] + 1;
        load_zt(user, iteration, ok);
        if (ok && tally(TapZt, ic_tz_data === zt_expected[user][ic_tz_addr])) begin
          $display("ERROR %0d taps: iteration %0d user %0d beat %0d: zt %h, expected %h", cycle,
                   iteration, user, ic_tz_addr, ic_tz_data, zt_expected[user][ic_tz_addr]);
        end
        if (ic_tz_last) zt_done[user]++;
      end

      // metrics
      if (map_llr_valid && !skip && current >= 0) begin
        user = int'(map_llr_user);
        iteration = llr_done[user] + 1;
        load_llr(user, iteration, ok);
        if (ok && tally(TapLlr, map_llr_data === llr_expected[user][map_llr_addr])) begin
          $display("ERROR %0d taps: iteration %0d user %0d beat %0d: LLRs %h, expected %h", cycle,
                   iteration, user, map_llr_addr, map_llr_data, llr_expected[user][map_llr_addr]);
        end
        if (map_llr_last) llr_done[user]++;
      end

      for (int lane = 0; lane < 2; lane++) begin

        // deinterleaved metrics into the decoder, one step per handshake in step order
        if (ilv_dec_valid[lane] && ilv_dec_ready[lane] && !skip && current >= 0) begin
          user = int'(ilv_dec_user[3*lane+:3]);
          iteration = dec_in_done[user] + 1;
          if (ilv_dec_first[lane]) dec_step[lane] = 0;
          step = dec_step[lane];
          load_code(user, iteration, ok);
          if (ok && step < Positions && tally(
                  TapDecIn,
                  ilv_dec_data[16*lane+:16] === {code_expected[user][2*step+1], code_expected[user][2*step]}
              )) begin
            $display("ERROR %0d taps: lane %0d iteration %0d user %0d step %0d: L %h, expected %h",
                     cycle, lane, iteration, user, step, ilv_dec_data[16*lane+:16], {
                     code_expected[user][2*step+1], code_expected[user][2*step]});
          end
          if (ilv_dec_last[lane]) begin
            if (tally(TapOrder, step == Positions - 1)) begin
              $display("ERROR %0d taps: lane %0d user %0d: ilv_dec_last on step %0d", cycle, lane,
                       user, step);
            end
            dec_in_done[user]++;
          end
          dec_step[lane] = ilv_dec_last[lane] ? 0 : step + 1;
        end

        // extrinsic values, any step order
        if (dec_ext_valid[lane] && current >= 0) begin
          ext_beats_of_job++;
          if (!skip) begin
            user = int'(dec_ext_user[3*lane+:3]);
            iteration = ext_done[user] + 1;
            step = int'(dec_ext_step[10*lane+:10]);

            // a 16-QAM user has a posteriori values and zero extrinsic values, QPSK the reverse
            if (qam_user(user)) begin
              if (tally(TapExt, dec_ext_data[16*lane+:16] === 16'd0)) begin
                $display(
                    "ERROR %0d taps: lane %0d iteration %0d user %0d step %0d: X %h of a 16-QAM user, expected zero",
                    cycle, lane, iteration, user, step, dec_ext_data[16*lane+:16]);
              end
              load_app(user, iteration, ok);
              if (ok && tally(
                      TapApp, dec_app_data[AppWidth*lane+:AppWidth] === app_expected[user][step]
                  )) begin
                $display(
                    "ERROR %0d taps: lane %0d iteration %0d user %0d step %0d: P %h, expected %h",
                    cycle, lane, iteration, user, step, dec_app_data[AppWidth*lane+:AppWidth],
                    app_expected[user][step]);
              end
            end else begin
              load_ext(user, iteration, ok);
              if (ok && tally(
                      TapExt,
                      dec_ext_data[16*lane+:16] === {ext_expected[user][2*step+1], ext_expected[user][2*step]}
                  )) begin
                $display(
                    "ERROR %0d taps: lane %0d iteration %0d user %0d step %0d: X %h, expected %h",
                    cycle, lane, iteration, user, step, dec_ext_data[16*lane+:16], {
                    ext_expected[user][2*step+1], ext_expected[user][2*step]});
              end
              if (tally(TapApp, dec_app_data[AppWidth*lane+:AppWidth] === '0)) begin
                $display(
                    "ERROR %0d taps: lane %0d iteration %0d user %0d step %0d: P %h of a QPSK user, expected zero",
                    cycle, lane, iteration, user, step, dec_app_data[AppWidth*lane+:AppWidth]);
              end
            end
            soft_pending[lane].push_back(16 * user + iteration);
            ext_beats[lane]++;
            if (dec_ext_last[lane]) begin
              if (tally(TapOrder, ext_beats[lane] == Positions)) begin
                $display(
                    "ERROR %0d taps: lane %0d user %0d: %0d extrinsic beats before dec_ext_last",
                    cycle, lane, user, ext_beats[lane]);
              end
              ext_beats[lane] = 0;
              ext_done[user]++;
            end
          end
        end

        // soft values, one beat per extrinsic beat of the lane
        if (map_sv_valid[lane] && !skip && current >= 0) begin
          if (soft_pending[lane].size() == 0) begin
            if (tally(TapSoft, 1'b0)) begin
              $display("ERROR %0d taps: lane %0d soft-value beat with no extrinsic beat before it",
                       cycle, lane);
            end
          end else begin
            user = soft_pending[lane][0] / 16;
            iteration = soft_pending[lane][0] % 16;
            void'(soft_pending[lane].pop_front());
            step = int'(map_sv_step[10*lane+:10]);
            load_soft(user, iteration, ok);
            if (ok && tally(
                    TapSoft,
                    map_sv_data[32*lane+:32] === {soft_expected[user][2*step+1], soft_expected[user][2*step]}
                )) begin
              $display(
                  "ERROR %0d taps: lane %0d iteration %0d user %0d step %0d: c %h, expected %h",
                  cycle, lane, iteration, user, step, map_sv_data[32*lane+:32], {
                  soft_expected[user][2*step+1], soft_expected[user][2*step]});
            end
          end
        end

        // variance and soft-value peak
        if (map_var_valid[lane] && !skip && current >= 0) begin
          user = int'(map_var_user[3*lane+:3]);
          iteration = var_done[user] + 1;
          load_var(user, iteration, ok);
          if (ok && tally(
                  TapVar,
                  map_var[16*lane+:16] === var_expected[user] &&
                          map_sv_peak[16*lane+:16] === peak_expected[user]
              )) begin
            $display(
                "ERROR %0d taps: lane %0d iteration %0d user %0d: var %h peak %h, expected %h %h",
                cycle, lane, iteration, user, map_var[16*lane+:16], map_sv_peak[16*lane+:16],
                var_expected[user], peak_expected[user]);
          end
          var_done[user]++;
        end

        // CRC result
        if (dec_done_valid[lane] && !skip && current >= 0) begin
          user = int'(dec_done_user[3*lane+:3]);
          iteration = crc_done[user] + 1;
          load_crc(user, iteration, ok);
          if (ok && !crc_zero_gain[user] && tally(
                  TapCrc, dec_done_crc[lane] === crc_expected[user]
              )) begin
            $display("ERROR %0d taps: lane %0d iteration %0d user %0d: crc %b, expected %b", cycle,
                     lane, iteration, user, dec_done_crc[lane], crc_expected[user]);
          end
          crc_done[user]++;
        end
      end

      // gather of the soft symbols, after the user's latest decode
      if (sch_gather_start && current >= 0) begin
        gather_user.push_back(int'(sch_gather_user));
        gather_iteration.push_back(ext_done[sch_gather_user]);
      end
      if (ilv_gather_valid && !skip && current >= 0) begin
        if (gather_read >= gather_user.size()) begin
          if (tally(TapGather, 1'b0)) begin
            $display("ERROR %0d taps: gather beat with no gather started", cycle);
          end
        end else begin
          user = gather_user[gather_read];
          iteration = gather_iteration[gather_read];
          load_gather(user, iteration, ok);
          if (ok && tally(
                  TapGather, ilv_gather_data === gather_expected[user][ilv_gather_addr]
              )) begin
            $display("ERROR %0d taps: gather of user %0d iteration %0d beat %0d: %h, expected %h",
                     cycle, user, iteration, ilv_gather_addr, ilv_gather_data,
                     gather_expected[user][ilv_gather_addr]);
          end
        end
      end
      if (ilv_gather_valid && ilv_gather_last) gather_read++;

      // retirement
      if (sch_retire_valid) begin
        void'(tally(TapRetire, 1'b1));
        if (retire_count < MaxJobs) begin
          retire_cycle[retire_count] = cycle;
          retire_value[retire_count] = sch_retire_cycles;
          retire_code[retire_count]  = int'(sch_retire_code);
        end
        retire_count++;
      end

      // forward starts last, so that a new job never takes this cycle's outputs
      if (sch_fwd_start) begin
        if (sch_fwd_src == 1'b0) begin
          if (antennas_left == 0) next_job();
          antennas_left--;
          if (!skip && current >= 0) begin
            if (tally(TapShift, sch_fwd_shift === shift_expected)) begin
              $display("ERROR %0d taps: antenna %0d transform with shift %0d, expected %0d", cycle,
                       sch_fwd_ant, sch_fwd_shift, shift_expected);
            end
            if (tally(TapOrder, ((job_antennas[current] >> sch_fwd_ant) & 1) == 1)) begin
              $display("ERROR %0d taps: transform of antenna %0d, which the job does not use",
                       cycle, sch_fwd_ant);
            end
          end
        end
        forward_source.push_back(int'(sch_fwd_src));
        forward_antenna.push_back(int'(sch_fwd_ant));
      end
    end
  end

  // handshakes between the scheduler and the units, counted for a watchdog report
  int count_sh = 0;
  int count_inv_beats = 0;
  int count_inv_last = 0;
  int count_assign = 0;
  int count_ctx = 0;
  int count_tz_beats = 0;
  int last_assign_ready = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_job_take) $display("%0d jobs: pfd_sch takes a job", cycle);
      if (sch_bind_valid) begin
        $display("%0d jobs: block %0d announced to the framers, slot %0d", cycle, sch_bind_block,
                 sch_bind_slot);
      end
      if (fft_rx_done) begin
        $display("%0d jobs: framers done with slot %0d, code %0d", cycle, fft_rx_slot, fft_rx_code);
      end
      if (sch_slot_release) $display("%0d jobs: slot %0d released", cycle, sch_slot_release_slot);
      if (sch_retire_valid) $display("%0d jobs: retirement, code %0d", cycle, sch_retire_code);
      if (ic_sh_valid) count_sh++;
      if (sch_inv_valid) count_inv_beats++;
      if (sch_inv_valid && sch_inv_last) count_inv_last++;
      if (sch_assign_valid) count_assign++;
      if (sch_ctx_valid) count_ctx++;
      if (sch_tz_valid) count_tz_beats++;
      if (ilv_assign_ready) last_assign_ready = cycle;
    end
  end

  // progress of the job in flight, for a watchdog report
  task automatic report_progress();
    $display(
        "taps: ic_sh_valid %0d, sch_inv_valid %0d beats (%0d last), sch_assign_valid %0d, sch_ctx_valid %0d, sch_tz_valid %0d beats, ilv_assign_ready last high at cycle %0d",
        count_sh, count_inv_beats, count_inv_last, count_assign, count_ctx, count_tz_beats,
        last_assign_ready);
    if (!enabled || current < 0) return;
    $display("taps: job tag %02x, pass %0d, %0d of %0d inverse transforms, %0d gathers started",
             current_tag, pass_iteration, inverse_index, inverse_user.size(), gather_user.size());
    for (int user = 0; user < Users; user++) begin
      if (job_users[current][user]) begin
        $display(
            "taps:   user %0d blocks done: zt %0d, LLRs %0d, decoder input %0d, extrinsic %0d, variance %0d, CRC %0d",
            user, zt_done[user], llr_done[user], dec_in_done[user], ext_done[user], var_done[user],
            crc_done[user]);
      end
    end
  endtask

  // summary, and the count of expected values that never appeared
  task automatic finish(output int missing);
    string line;
    missing = 0;
    if (!enabled) return;
    for (int tap = 0; tap < Taps; tap++) begin
      line = $sformatf("tap %s: %0d compared", tap_name[tap], tap_checks[tap]);
      if (tap_expected[tap] > 0) line = {line, $sformatf(" of %0d expected", tap_expected[tap])};
      line = {line, $sformatf(", %0d errors", tap_errors[tap])};
      if (tap_errors[tap] > 0) line = {line, $sformatf(", first at cycle %0d", tap_first[tap])};
      $display("%s", line);
      if (tap_expected[tap] > 0 && tap_checks[tap] < tap_expected[tap]) begin
        $display("ERROR taps: %s compared %0d of %0d values", tap_name[tap], tap_checks[tap],
                 tap_expected[tap]);
        missing++;
      end
    end
  endtask

endmodule
