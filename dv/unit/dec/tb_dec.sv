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
  localparam int DropWordsTaken[5] = '{0, 1, 16, 31, 32};
  localparam int DropDelayMax = 5;
  localparam int DropBlocks = 12;
  localparam int FlushCycles = 8;
  localparam int FlushDelay = 300;
  localparam logic [15:0] TableWriteOnes = 16'h080e;
  localparam logic [15:0] TableReadMask = 16'hf7f1;

  `include "tb_dec_common.svh"

  // case files beside the trellis
  string vector_dir;
  string table_dir;
  logic [7:0] case_llr[CasesMax][CodeBits];
  logic [7:0] case_ext[CasesMax][CodeBits];
  logic case_hard[CasesMax][Steps];
  logic case_crc[CasesMax];
  logic [31:0] case_payload[CasesMax][PayloadWords];

  logic [7:0] file_llr[CodeBits];
  logic [7:0] file_ext[CodeBits];
  logic file_hard[Steps];
  logic file_crc[1];
  logic [31:0] file_payload[PayloadWords];

  task automatic read_case(input string folder);
    $readmemh({folder, "/llr.hex"}, file_llr);
    $readmemh({folder, "/ext.hex"}, file_ext);
    $readmemh({folder, "/hard.hex"}, file_hard);
    $readmemh({folder, "/crc.hex"}, file_crc);
    $readmemh({folder, "/payload.hex"}, file_payload);
    case_llr[case_count] = file_llr;
    case_ext[case_count] = file_ext;
    case_hard[case_count] = file_hard;
    case_crc[case_count] = file_crc[0];
    case_payload[case_count] = file_payload;
  endtask

  // what the common driver and monitors ask of a case
  function automatic logic [15:0] step_input(input int case_index, input int step);
    return {case_llr[case_index][2*step+1], case_llr[case_index][2*step]};
  endfunction

  function automatic bit block_mode(input int case_index, input bit mode);
    return mode;
  endfunction

  function automatic void block_started(input block_t block);
  endfunction

  function automatic void block_checked(input block_t block);
  endfunction

  function automatic void packet_checked(input packet_t packet);
  endfunction

  function automatic logic expected_crc(input int case_index);
    return case_crc[case_index];
  endfunction

  function automatic int payload_words(input int case_index);
    return PayloadWords;
  endfunction

  function automatic logic [31:0] payload_word(input int case_index, input int index);
    return case_payload[case_index][index];
  endfunction

  task automatic check_step(input int lane, input block_t block, input int step);
    logic [15:0] expected;
    expected = {case_ext[block.case_index][2*step+1], case_ext[block.case_index][2*step]};
    check(dec_ext_data[16*lane+:16] === expected, $sformatf(
          "lane %0d %s step %0d: extrinsic %h, expected %h",
          lane,
          case_name[block.case_index],
          step,
          dec_ext_data[16*lane+:16],
          expected
          ));
  endtask

  task automatic play_list(input int lane, input string names[$], input int gap_percent,
                           input bit mode = 1'b0);
    foreach (names[index]) begin
      play(lane, find_case(names[index]), gap_percent, -1, index + 1 < names.size(), mode);
      if (abort_drivers) return;
    end
  endtask

  // ports stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          ilv_dec_ready == 2'b00 && !m_axis_bits_tvalid && dec_ext_valid == 2'b00 &&
                dec_done_valid == 2'b00,
          "an output is active in reset");
    end
  end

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
    packet_shown = 1'b0;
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

    // Flush in mid-block. Each lane holds a decoded block with no decision and is inside the next
    // one, so both of its buffers are taken. After the flush the tables are kept and each lane
    // decodes two blocks with no decision between them, which needs both of its buffers.
    $display("flush in mid-block");
    write_table(1'b0, case_trellis[case_23_35]);
    hold_decisions = 1'b1;
    fork
      begin
        play(0, case_23_35, 0, -1, 1'b1);
        play(0, case_23_35, 0);
      end
      begin
        play(1, case_23_35, 2, -1, 1'b1);
        play(1, case_23_35, 2);
      end
      begin
        wait_decided(1);
        repeat (FlushDelay) @(posedge clk);
        check(ext_queue[0].size() == 1 && ext_queue[1].size() == 1,
              "a lane is not inside its second block at the flush");
        flush_dut();
      end
    join
    check_table(1'b0, case_trellis[case_23_35]);
    check_table(1'b1, qam_table);
    begin
      int checked_before;
      int case_last;
      checked_before = blocks_checked;
      case_last = find_case(names_23_35[names_23_35.size()-1]);
      fork
        begin
          play(0, case_23_35, 0, -1, 1'b1);
          play(0, case_last, 0);
        end
        begin
          play(1, case_last, 3, -1, 1'b1);
          play(1, case_23_35, 0);
        end
      join
      wait_decided(2);
      check(blocks_checked - checked_before == 4, $sformatf(
            "%0d blocks decoded after the flush, expected 4", blocks_checked - checked_before));
    end
    hold_decisions = 1'b0;
    wait_quiet();
    write_table(1'b0, case_trellis[case_57]);

    // packet drops between the lanes, then the next blocks as usual
    $display("packet drops");
    begin
      int drop_list[$];
      for (int index = 0; index < DropBlocks; index++)
      drop_list.push_back(find_case(names_57[index%names_57.size()]));
      drop_cases(drop_list);
    end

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
              2 * names_parallel8.size() + 2 * names_qam16.size() + 2 * names_parallel16.size() +
              2 * DropBlocks,
        $sformatf("only %0d blocks checked", blocks_checked));
    check(packets_checked > 0, "no packet checked");
    $display("%0d blocks, %0d packets, %0d dropped, %0d checks, %0d errors", blocks_checked,
             packets_checked, packets_dropped, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED, %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
