module tb_dec;

  localparam int ClockPeriod = 10;
  localparam int Lanes = 2;
  localparam int Steps = 1024;
  localparam longint BlockCycles = 1024;
  localparam int CodeBits = 2 * Steps;
  localparam int PayloadWords = 32;
  localparam int TableEntries = 128;
  localparam int CasesMax = 32;
  localparam longint WatchdogCycles = 120000;
  localparam int DecisionDelayMax = 150;
  localparam int SendPercent = 80;
  localparam int ReadyPercent = 70;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge of the asynchronous reset before the first clock edge
  initial #1 rst_n = 1'b0;

  // device under test
  logic [ 1:0] ilv_dec_valid;
  wire  [ 1:0] ilv_dec_ready;
  logic [31:0] ilv_dec_data;
  logic [ 1:0] ilv_dec_first;
  logic [ 1:0] ilv_dec_last;
  logic [ 5:0] ilv_dec_user;
  logic [ 1:0] ilv_dec_mode;
  logic        ctl_trellis_wr_valid;
  logic        ctl_trellis_table;
  logic [ 3:0] ctl_trellis_state;
  logic [ 2:0] ctl_trellis_branch;
  logic [15:0] ctl_trellis_wdata;
  wire  [15:0] dec_trellis_rdata;
  wire  [ 1:0] dec_ext_valid;
  wire  [19:0] dec_ext_step;
  wire  [31:0] dec_ext_data;
  wire  [ 5:0] dec_ext_user;
  wire  [ 1:0] dec_ext_last;
  wire  [ 1:0] dec_done_valid;
  wire  [ 5:0] dec_done_user;
  wire  [ 1:0] dec_done_crc;
  logic [ 1:0] sch_rel_valid;
  logic [ 1:0] sch_rel_send;
  logic [63:0] sch_rel_header;
  wire         dec_bits_idle;
  wire         dec_perr;
  wire         m_axis_bits_tvalid;
  logic        m_axis_bits_tready;
  wire  [31:0] m_axis_bits_tdata;
  wire         m_axis_bits_tlast;

  pfd_dec u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ilv_dec_valid       (ilv_dec_valid),
      .ilv_dec_ready       (ilv_dec_ready),
      .ilv_dec_data        (ilv_dec_data),
      .ilv_dec_first       (ilv_dec_first),
      .ilv_dec_last        (ilv_dec_last),
      .ilv_dec_user        (ilv_dec_user),
      .ilv_dec_mode        (ilv_dec_mode),
      .ctl_trellis_wr_valid(ctl_trellis_wr_valid),
      .ctl_trellis_table   (ctl_trellis_table),
      .ctl_trellis_state   (ctl_trellis_state),
      .ctl_trellis_branch  (ctl_trellis_branch),
      .ctl_trellis_wdata   (ctl_trellis_wdata),
      .dec_trellis_rdata   (dec_trellis_rdata),
      .dec_ext_valid       (dec_ext_valid),
      .dec_ext_step        (dec_ext_step),
      .dec_ext_data        (dec_ext_data),
      .dec_ext_user        (dec_ext_user),
      .dec_ext_last        (dec_ext_last),
      .dec_done_valid      (dec_done_valid),
      .dec_done_user       (dec_done_user),
      .dec_done_crc        (dec_done_crc),
      .sch_rel_valid       (sch_rel_valid),
      .sch_rel_send        (sch_rel_send),
      .sch_rel_header      (sch_rel_header),
      .dec_bits_idle       (dec_bits_idle),
      .dec_perr            (dec_perr),
      .m_axis_bits_tvalid  (m_axis_bits_tvalid),
      .m_axis_bits_tready  (m_axis_bits_tready),
      .m_axis_bits_tdata   (m_axis_bits_tdata),
      .m_axis_bits_tlast   (m_axis_bits_tlast)
  );

  // results
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $error("%s", what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // vectors of the bit-true model, one folder per case
  string vector_dir;
  string table_dir;
  string case_name[CasesMax];
  int case_count = 0;
  logic [15:0] case_trellis[CasesMax][TableEntries];
  logic [7:0] case_llr[CasesMax][CodeBits];
  logic [7:0] case_ext[CasesMax][CodeBits];
  logic case_hard[CasesMax][Steps];
  logic case_crc[CasesMax];
  logic [31:0] case_payload[CasesMax][PayloadWords];

  logic [15:0] file_trellis[TableEntries];
  logic [7:0] file_llr[CodeBits];
  logic [7:0] file_ext[CodeBits];
  logic file_hard[Steps];
  logic file_crc[1];
  logic [31:0] file_payload[PayloadWords];

  task automatic load_cases(input string dir);
    int list;
    string name;
    string folder;
    list = $fopen({dir, "/cases.txt"}, "r");
    if (list == 0) $fatal(1, "no case list in %s", dir);
    while ($fscanf(
        list, "%s", name
    ) == 1) begin
      if (case_count == CasesMax) $fatal(1, "more than %0d cases", CasesMax);
      folder = {dir, "/", name};
      $readmemh({folder, "/trellis.hex"}, file_trellis);
      $readmemh({folder, "/llr.hex"}, file_llr);
      $readmemh({folder, "/ext.hex"}, file_ext);
      $readmemh({folder, "/hard.hex"}, file_hard);
      $readmemh({folder, "/crc.hex"}, file_crc);
      $readmemh({folder, "/payload.hex"}, file_payload);
      case_name[case_count] = name;
      case_trellis[case_count] = file_trellis;
      case_llr[case_count] = file_llr;
      case_ext[case_count] = file_ext;
      case_hard[case_count] = file_hard;
      case_crc[case_count] = file_crc[0];
      case_payload[case_count] = file_payload;
      case_count++;
    end
    $fclose(list);
  endtask

  function automatic int find_case(input string name);
    for (int index = 0; index < case_count; index++) begin
      if (case_name[index] == name) return index;
    end
    $fatal(1, "case %s was not loaded", name);
    return 0;
  endfunction

  // blocks in flight, per lane in decoding order
  typedef struct {
    int case_index;
    int user;
    int serial;
  } block_t;

  block_t ext_queue[Lanes][$];
  block_t done_queue[Lanes][$];
  block_t decide_queue[Lanes][$];
  longint decide_cycle[Lanes][$];
  int serial_count = 0;
  int user_count[Lanes] = '{0, 0};
  bit seen[Lanes][Steps];
  int seen_count[Lanes] = '{0, 0};
  longint first_beat_cycle[int];
  longint last_beat_cycle[int];
  longint ext_last_cycle[int];
  longint done_cycle[int];
  int blocks_checked = 0;
  int packets_checked = 0;
  bit abort_drivers = 1'b0;
  bit sync_decisions = 1'b0;
  bit late_decisions[Lanes] = '{1'b0, 1'b0};
  bit measure_lane0 = 1'b0;
  longint lane0_first_cycles[$];

  typedef struct {
    int case_index;
    logic [31:0] header;
  } packet_t;

  packet_t packet_queue[$];

  // step source of one lane
  task automatic play(input int lane, input int case_index, input int gap_percent,
                      input int user = -1, input bit more = 1'b0, input bit mode = 1'b0);
    block_t block;
    block.case_index = case_index;
    block.user = user >= 0 ? user : 2 * (user_count[lane] % 4) + lane;
    block.serial = serial_count;
    user_count[lane]++;
    serial_count++;
    for (int step = 0; step < Steps; step++) begin
      @(negedge clk);
      while (!abort_drivers && $urandom_range(
          99
      ) < gap_percent) begin
        ilv_dec_valid[lane] = 1'b0;
        @(negedge clk);
      end
      if (abort_drivers) begin
        ilv_dec_valid[lane] = 1'b0;
        return;
      end
      ilv_dec_valid[lane] = 1'b1;
      ilv_dec_data[16*lane+:16] = {case_llr[case_index][2*step+1], case_llr[case_index][2*step]};
      ilv_dec_first[lane] = step == 0;
      ilv_dec_last[lane] = step == Steps - 1;
      ilv_dec_user[3*lane+:3] = block.user[2:0];
      ilv_dec_mode[lane] = mode;
      while (!ilv_dec_ready[lane]) begin
        @(negedge clk);
        if (abort_drivers) begin
          ilv_dec_valid[lane] = 1'b0;
          return;
        end
      end
      @(posedge clk);
      if (step == 0) begin
        ext_queue[lane].push_back(block);
        first_beat_cycle[block.serial] = cycle;
        if (measure_lane0 && lane == 0) lane0_first_cycles.push_back(cycle);
      end
      if (step == Steps - 1) last_beat_cycle[block.serial] = cycle;
    end
    // the next block's first step follows at once
    if (!more) begin
      @(negedge clk);
      ilv_dec_valid[lane] = 1'b0;
    end
  endtask

  task automatic play_list(input int lane, input string names[$], input int gap_percent,
                           input bit mode = 1'b0);
    foreach (names[index]) begin
      play(lane, find_case(names[index]), gap_percent, -1, index + 1 < names.size(), mode);
      if (abort_drivers) return;
    end
  endtask

  // extrinsic values, step by step
  always @(posedge clk) begin : ext_monitor
    block_t block;
    int step;
    logic [15:0] expected;
    if (rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (dec_ext_valid[lane]) begin
          if (ext_queue[lane].size() == 0) begin
            check(0, $sformatf("lane %0d: extrinsic beat with no block in flight", lane));
          end else begin
            block = ext_queue[lane][0];
            step = int'(dec_ext_step[10*lane+:10]);
            expected = {case_ext[block.case_index][2*step+1], case_ext[block.case_index][2*step]};
            check(dec_ext_data[16*lane+:16] === expected, $sformatf(
                  "lane %0d %s step %0d: extrinsic %h, expected %h",
                  lane,
                  case_name[block.case_index],
                  step,
                  dec_ext_data[16*lane+:16],
                  expected
                  ));
            check(dec_ext_user[3*lane+:3] == block.user[2:0], $sformatf(
                  "lane %0d step %0d: user %0d, expected %0d",
                  lane,
                  step,
                  dec_ext_user[3*lane+:3],
                  block.user
                  ));
            check(!seen[lane][step], $sformatf("lane %0d: step %0d twice", lane, step));
            seen[lane][step] = 1'b1;
            seen_count[lane]++;
            if (dec_ext_last[lane]) begin
              check(seen_count[lane] == Steps, $sformatf(
                    "lane %0d: last extrinsic beat after %0d steps", lane, seen_count[lane]));
              ext_last_cycle[block.serial] = cycle;
              for (int index = 0; index < Steps; index++) seen[lane][index] = 1'b0;
              seen_count[lane] = 0;
              done_queue[lane].push_back(block);
              void'(ext_queue[lane].pop_front());
            end
          end
        end
      end
    end
  end

  // check results and decisions
  always @(posedge clk) begin : done_monitor
    block_t block;
    if (rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (dec_done_valid[lane]) begin
          if (done_queue[lane].size() == 0) begin
            check(0, $sformatf("lane %0d: done before the last extrinsic beat", lane));
          end else begin
            block = done_queue[lane].pop_front();
            check(dec_done_user[3*lane+:3] == block.user[2:0], $sformatf(
                  "lane %0d: done for user %0d, expected %0d",
                  lane,
                  dec_done_user[3*lane+:3],
                  block.user
                  ));
            check(dec_done_crc[lane] == case_crc[block.case_index], $sformatf(
                  "lane %0d %s: crc %0d, expected %0d",
                  lane,
                  case_name[block.case_index],
                  dec_done_crc[lane],
                  case_crc[block.case_index]
                  ));
            done_cycle[block.serial] = cycle;
            blocks_checked++;
            decide_queue[lane].push_back(block);
            decide_cycle[lane].push_back(cycle + longint'(sync_decisions ? 20 : $urandom_range(
                                         DecisionDelayMax)));
          end
        end
      end
    end
  end

  // decisions, and the packets they release in order
  initial begin : decisions
    packet_t released[$];
    int released_user[$];
    block_t block;
    packet_t packet;
    sch_rel_valid  = 2'b00;
    sch_rel_send   = 2'b00;
    sch_rel_header = 64'd0;
    forever begin
      released.delete();
      released_user.delete();
      @(negedge clk);
      sch_rel_valid = 2'b00;
      for (int lane = 0; lane < Lanes; lane++) begin
        // a late decision meets the completion of the lane's next block
        if (rst_n && decide_queue[lane].size() != 0 && (late_decisions[lane] ?
            dec_done_valid[lane] || (ext_queue[lane].size() == 0 && done_queue[lane].size() == 0 &&
            decide_cycle[lane][0] <= cycle) : decide_cycle[lane][0] <= cycle)) begin
          block = decide_queue[lane].pop_front();
          void'(decide_cycle[lane].pop_front());
          sch_rel_valid[lane] = 1'b1;
          sch_rel_send[lane] = sync_decisions || $urandom_range(99) < SendPercent;
          sch_rel_header[32*lane+:32] = $urandom();
          if (sch_rel_send[lane]) begin
            packet.case_index = block.case_index;
            packet.header = sch_rel_header[32*lane+:32];
            if (released.size() != 0 && block.user < released_user[0]) begin
              released.push_front(packet);
              released_user.push_front(block.user);
            end else begin
              released.push_back(packet);
              released_user.push_back(block.user);
            end
          end
        end
      end
      foreach (released[index]) packet_queue.push_back(released[index]);
    end
  end

  // bit packets
  logic [31:0] packet_words[$];

  initial begin
    m_axis_bits_tready = 1'b0;
    forever begin
      @(negedge clk);
      m_axis_bits_tready = $urandom_range(99) < ReadyPercent;
    end
  end

  always @(posedge clk) begin : packet_monitor
    packet_t packet;
    if (rst_n && m_axis_bits_tvalid && m_axis_bits_tready) begin
      packet_words.push_back(m_axis_bits_tdata);
      if (m_axis_bits_tlast) begin
        if (packet_queue.size() == 0) begin
          check(0, "packet with no release");
        end else begin
          packet = packet_queue.pop_front();
          check(packet_words.size() == PayloadWords + 1, $sformatf(
                "packet of %0d words, expected %0d", packet_words.size(), PayloadWords + 1));
          check(packet_words[0] == packet.header, $sformatf(
                "packet header %h, expected %h", packet_words[0], packet.header));
          for (int index = 1; index < packet_words.size() && index <= PayloadWords; index++) begin
            check(packet_words[index] == case_payload[packet.case_index][index-1], $sformatf(
                  "%s payload word %0d: %h, expected %h",
                  case_name[packet.case_index],
                  index - 1,
                  packet_words[index],
                  case_payload[packet.case_index][index-1]
                  ));
          end
          packets_checked++;
        end
        packet_words.delete();
      end
    end
  end

  // ports stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          ilv_dec_ready == 2'b00 && !m_axis_bits_tvalid && dec_ext_valid == 2'b00 &&
                dec_done_valid == 2'b00,
          "an output is active in reset");
    end
  end

  task automatic wait_quiet();
    int waited = 0;
    while (ext_queue[0].size() + ext_queue[1].size() + done_queue[0].size() +
           done_queue[1].size() + decide_queue[0].size() + decide_queue[1].size() +
           packet_queue.size() != 0 || !dec_bits_idle) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) $fatal(1, "blocks still open after %0d cycles", waited);
    end
    repeat (10) @(posedge clk);
  endtask

  // table access
  task automatic write_table(input bit table_index, input logic [15:0] words[TableEntries]);
    for (int entry = 0; entry < TableEntries; entry++) begin
      @(negedge clk);
      ctl_trellis_wr_valid = 1'b1;
      ctl_trellis_table = table_index;
      ctl_trellis_state = entry[6:3];
      ctl_trellis_branch = entry[2:0];
      ctl_trellis_wdata = words[entry] | 16'h080e;
    end
    @(negedge clk);
    ctl_trellis_wr_valid = 1'b0;
  endtask

  task automatic check_table(input bit table_index, input logic [15:0] words[TableEntries]);
    for (int entry = 0; entry < TableEntries; entry++) begin
      @(negedge clk);
      ctl_trellis_table  = table_index;
      ctl_trellis_state  = entry[6:3];
      ctl_trellis_branch = entry[2:0];
      #1;
      check(dec_trellis_rdata == (words[entry] & 16'hf7f1), $sformatf(
            "table %0d entry %0d reads %h, expected %h",
            table_index,
            entry,
            dec_trellis_rdata,
            words[entry]
            ));
    end
  endtask

  // the four-state 16-QAM code of the reset value
  function automatic logic [15:0] qam_entry(input int state, input int branch);
    int next;
    if (state >= 4) return 16'h0000;
    next = ((state >> 1) ^ (branch & 1)) | ((state & 1) << 1);
    return 16'(1 | (next << 4) | (branch << 8) | (((branch << 1) | (state & 1)) << 12));
  endfunction

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    abort_drivers = 1'b1;
    ilv_dec_valid = 2'b00;
    ctl_trellis_wr_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    ilv_dec_valid = 2'b00;
    for (int lane = 0; lane < Lanes; lane++) begin
      ext_queue[lane].delete();
      done_queue[lane].delete();
      decide_queue[lane].delete();
      decide_cycle[lane].delete();
      for (int index = 0; index < Steps; index++) seen[lane][index] = 1'b0;
      seen_count[lane] = 0;
    end
    packet_queue.delete();
    packet_words.delete();
    abort_drivers = 1'b0;
    rst_n = 1'b1;
  endtask

  // one lane back to back, the other with gaps
  initial begin
    string names_57[$];
    string names_57_reversed[$];
    string names_23_35[$];
    string names_qam4[$];
    string names_parallel8[$];
    string names_parallel8_reversed[$];
    string names_qam16[$];
    string names_qam16_reversed[$];
    string names_parallel16[$];
    string names_parallel16_reversed[$];
    logic [15:0] qam_table[TableEntries];
    int case_57;
    int case_23_35;
    int seed;

    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "no +vectors=DIR");
    if (!$value$plusargs("tables=%s", table_dir)) $fatal(1, "no +tables=DIR");
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    load_cases(vector_dir);
    load_cases(table_dir);
    foreach (case_name[index]) begin
      if (index >= case_count) break;
      if (case_name[index].substr(
              case_name[index].len() - 3, case_name[index].len() - 1
          ) == "_57") begin
        names_57.push_back(case_name[index]);
        names_57_reversed.push_front(case_name[index]);
      end else if (case_name[index].len() > 6 && case_name[index].substr(
              case_name[index].len() - 6, case_name[index].len() - 1
          ) == "_23_35") begin
        names_23_35.push_back(case_name[index]);
      end else if (case_name[index].substr(0, 4) == "qam4_") begin
        names_qam4.push_back(case_name[index]);
      end else if (case_name[index].substr(0, 9) == "parallel8_") begin
        names_parallel8.push_back(case_name[index]);
        names_parallel8_reversed.push_front(case_name[index]);
      end else if (case_name[index].substr(0, 5) == "qam16_") begin
        names_qam16.push_back(case_name[index]);
        names_qam16_reversed.push_front(case_name[index]);
      end else if (case_name[index].substr(0, 10) == "parallel16_") begin
        names_parallel16.push_back(case_name[index]);
        names_parallel16_reversed.push_front(case_name[index]);
      end
    end
    if (names_57.size() < 2 || names_23_35.size() < 1 || names_qam4.size() < 2 ||
        names_parallel8.size() < 1 || names_qam16.size() < 1 || names_parallel16.size() < 1)
      $fatal(1, "too few decoder cases");
    case_57 = find_case(names_57[0]);
    case_23_35 = find_case(names_23_35[0]);
    for (int entry = 0; entry < TableEntries; entry++)
    qam_table[entry] = qam_entry(entry / 8, entry % 8);

    ilv_dec_valid = 2'b00;
    ilv_dec_data = 32'd0;
    ilv_dec_first = 2'b00;
    ilv_dec_last = 2'b00;
    ilv_dec_user = 6'd0;
    ilv_dec_mode = 2'b00;
    ctl_trellis_wr_valid = 1'b0;
    ctl_trellis_table = 1'b0;
    ctl_trellis_state = 4'd0;
    ctl_trellis_branch = 3'd0;
    ctl_trellis_wdata = 16'd0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset tables
    check_table(1'b0, case_trellis[case_57]);
    check_table(1'b1, qam_table);

    // the (5,7) code from reset, the first step offered in the first cycle after reset
    $display("(5,7) code, %0d cases per lane", names_57.size());
    measure_lane0 = 1'b1;
    fork
      play_list(0, names_57, 0);
      play_list(1, names_57_reversed, 5);
    join
    measure_lane0 = 1'b0;
    wait_quiet();

    // a 16-state code through the write port
    $display("16-state code, %0d cases per lane", names_23_35.size());
    write_table(1'b0, case_trellis[case_23_35]);
    check_table(1'b0, case_trellis[case_23_35]);
    late_decisions[1] = 1'b1;
    fork
      play_list(0, names_23_35, 3);
      play_list(1, names_23_35, 0);
    join
    wait_quiet();
    late_decisions[1] = 1'b0;

    // back to the (5,7) code, both lanes in step so that their packets are released together
    $display("(5,7) code written back, lanes in step");
    write_table(1'b0, case_trellis[case_57]);
    check_table(1'b0, case_trellis[case_57]);
    sync_decisions = 1'b1;
    fork
      play(0, find_case(names_57[1]), 0, 5);
      play(1, find_case(names_57[0]), 0, 2);
    join
    wait_quiet();
    sync_decisions = 1'b0;

    // parallel transitions with QPSK metrics: the 16-QAM reset table written into table 0, then a
    // random table (mode 1 decodes with 16-QAM metrics, which tb_dec_qam checks)
    $display("parallel transitions, %0d and %0d cases", names_qam4.size(), names_parallel8.size());
    check_table(1'b1, case_trellis[find_case(names_qam4[0])]);
    write_table(1'b0, case_trellis[find_case(names_qam4[0])]);
    check_table(1'b0, case_trellis[find_case(names_qam4[0])]);
    fork
      play_list(0, names_qam4, 0);
      play(1, find_case(names_qam4[1]), 4);
    join
    wait_quiet();
    write_table(1'b0, case_trellis[find_case(names_parallel8[0])]);
    check_table(1'b0, case_trellis[find_case(names_parallel8[0])]);
    fork
      play_list(0, names_parallel8, 2);
      play_list(1, names_parallel8_reversed, 0);
    join
    wait_quiet();

    // sixteen states with parallel transitions and QPSK metrics: a 16-state 16-QAM code in table 0,
    // then a random table
    $display("16 states with parallel transitions, %0d and %0d cases", names_qam16.size(),
             names_parallel16.size());
    write_table(1'b0, case_trellis[find_case(names_qam16[0])]);
    check_table(1'b0, case_trellis[find_case(names_qam16[0])]);
    fork
      play_list(0, names_qam16, 0);
      play_list(1, names_qam16_reversed, 3);
    join
    wait_quiet();
    write_table(1'b0, case_trellis[find_case(names_parallel16[0])]);
    check_table(1'b0, case_trellis[find_case(names_parallel16[0])]);
    fork
      play_list(0, names_parallel16, 2);
      play_list(1, names_parallel16_reversed, 0);
    join
    wait_quiet();

    // reset in mid-block, after a reload of the 16-state code
    $display("reset in mid-block");
    write_table(1'b0, case_trellis[case_23_35]);
    fork
      play(0, case_23_35, 0);
      play(1, case_23_35, 2);
      begin
        repeat (700) @(posedge clk);
        reset_dut(5);
      end
    join
    check_table(1'b0, case_trellis[case_57]);
    check_table(1'b1, qam_table);
    fork
      play_list(0, names_57, 2);
      play_list(1, names_57, 0);
    join
    wait_quiet();

    // measured figures
    begin
      longint latency_ext;
      longint latency_done;
      longint latency_least;
      longint period_min;
      longint period_max;
      int periods;
      latency_ext = 0;
      latency_done = 0;
      latency_least = 0;
      period_min = 0;
      period_max = 0;
      periods = 0;
      foreach (done_cycle[serial]) begin
        if (last_beat_cycle.exists(serial) && ext_last_cycle.exists(serial)) begin
          if (ext_last_cycle[serial] - last_beat_cycle[serial] > latency_ext)
            latency_ext = ext_last_cycle[serial] - last_beat_cycle[serial];
          if (latency_least == 0 || ext_last_cycle[serial] - last_beat_cycle[serial] < latency_least)
            latency_least = ext_last_cycle[serial] - last_beat_cycle[serial];
          if (done_cycle[serial] - last_beat_cycle[serial] > latency_done)
            latency_done = done_cycle[serial] - last_beat_cycle[serial];
        end
      end
      for (int index = 1; index < lane0_first_cycles.size(); index++) begin
        longint period;
        period = lane0_first_cycles[index] - lane0_first_cycles[index-1];
        if (periods == 0 || period < period_min) period_min = period;
        if (period > period_max) period_max = period;
        periods++;
      end
      $display("lane 0 back to back: %0d to %0d cycles per block", period_min, period_max);
      $display("last step in to last extrinsic beat: %0d to %0d cycles", latency_least,
               latency_ext);
      $display("last step in to the CRC result: at most %0d cycles", latency_done);
      check(periods > 0 && period_min == BlockCycles && period_max == BlockCycles, $sformatf(
            "back-to-back blocks take %0d to %0d cycles", period_min, period_max));
    end

    check(
        blocks_checked >= 4 * names_57.size() + 2 * names_23_35.size() + 2 + names_qam4.size() + 1 +
              2 * names_parallel8.size() + 2 * names_qam16.size() + 2 * names_parallel16.size(),
        $sformatf("only %0d blocks checked", blocks_checked));
    check(packets_checked > 0, "no packet checked");
    $display("%0d blocks, %0d packets, %0d checks, %0d errors", blocks_checked, packets_checked,
             checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED, %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
