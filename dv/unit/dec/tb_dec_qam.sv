module tb_dec_qam;

  localparam int ClockPeriod = 10;
  localparam int Lanes = 2;
  localparam int Steps = 1024;
  localparam int TableEntries = 128;
  localparam int QpskWords = 32;
  localparam int QamWords = 96;
  localparam int CasesMax = 8;
  localparam longint WatchdogCycles = 100000;
  localparam int DecisionDelayMax = 150;
  localparam int SendPercent = 85;
  localparam int ReadyPercent = 70;
  localparam int DropWordsTaken[3] = '{0, 48, 96};
  localparam int DropDelayMax = 5;
  localparam int DropBlocks = 10;
  localparam int FlushCycles = 8;
  localparam logic [15:0] TableWriteOnes = 16'h0000;
  localparam logic [15:0] TableReadMask = 16'hffff;

  `include "tb_dec_common.svh"

  // case files beside the trellis
  bit case_mode[CasesMax];
  bit case_crc[CasesMax];
  logic [15:0] case_in[CasesMax][Steps];
  logic [15:0] case_ext[CasesMax][Steps];
  logic [Symbols*AppW-1:0] case_app[CasesMax][Steps];
  logic [31:0] case_payload[CasesMax][QamWords];

  logic [0:0] file_bit[1];
  logic [15:0] file_in[Steps];
  logic [15:0] file_ext[Steps];
  logic [Symbols*AppW-1:0] file_app[Steps];
  logic [31:0] file_payload[QamWords];

  task automatic read_case(input string folder);
    $readmemh({folder, "/mode.hex"}, file_bit);
    case_mode[case_count] = file_bit[0];
    $readmemh({folder, "/crc.hex"}, file_bit);
    case_crc[case_count] = file_bit[0];
    $readmemh({folder, "/in.hex"}, file_in);
    $readmemh({folder, "/ext.hex"}, file_ext);
    $readmemh({folder, "/app.hex"}, file_app);
    for (int index = 0; index < QamWords; index++) file_payload[index] = 32'hxxxxxxxx;
    $readmemh({folder, "/payload.hex"}, file_payload);
    case_in[case_count] = file_in;
    case_ext[case_count] = file_ext;
    case_app[case_count] = file_app;
    case_payload[case_count] = file_payload;
  endtask

  // 16-QAM blocks and packets
  bit serial_qam[int];
  int qam_blocks_checked = 0;
  int qam_packets_checked = 0;
  int saturated_app_values = 0;

  // what the common driver and monitors ask of a case
  function automatic logic [15:0] step_input(input int case_index, input int step);
    return case_in[case_index][step];
  endfunction

  function automatic bit block_mode(input int case_index, input bit mode);
    return case_mode[case_index];
  endfunction

  function automatic void block_started(input block_t block);
    serial_qam[block.serial] = case_mode[block.case_index];
  endfunction

  function automatic void block_checked(input block_t block);
    if (case_mode[block.case_index]) qam_blocks_checked++;
  endfunction

  function automatic void packet_checked(input packet_t packet);
    if (case_mode[packet.case_index]) qam_packets_checked++;
  endfunction

  function automatic logic expected_crc(input int case_index);
    return case_crc[case_index];
  endfunction

  // 1,006 payload bits in 32 words for QPSK, 3,050 in 96 for 16-QAM
  function automatic int payload_words(input int case_index);
    return case_mode[case_index] ? QamWords : QpskWords;
  endfunction

  function automatic logic [31:0] payload_word(input int case_index, input int index);
    return case_payload[case_index][index];
  endfunction

  // extrinsic and code symbol values
  task automatic check_step(input int lane, input block_t block, input int step);
    logic [Symbols*AppW-1:0] app;
    app = dec_app_data[Symbols*AppW*lane+:Symbols*AppW];
    check(dec_ext_data[16*lane+:16] === case_ext[block.case_index][step], $sformatf(
          "lane %0d %s step %0d: extrinsic %h, expected %h",
          lane,
          case_name[block.case_index],
          step,
          dec_ext_data[16*lane+:16],
          case_ext[block.case_index][step]
          ));
    if (case_mode[block.case_index]) begin
      check(app === case_app[block.case_index][step], $sformatf(
            "lane %0d %s step %0d: code symbol values %h, expected %h",
            lane,
            case_name[block.case_index],
            step,
            app,
            case_app[block.case_index][step]
            ));
      for (int symbol = 0; symbol < Symbols; symbol++) begin
        if (app[AppW*symbol+:AppW] == 10'h3ff) saturated_app_values++;
      end
    end
  endtask

  initial begin
    string vector_dir;
    int seed;
    int qam_clean;
    int qam_noisy;
    int qam_random;
    int qam_table16;
    int qpsk_57;

    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "no +vectors=DIR");
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    load_cases(vector_dir);
    qam_clean = find_case("qam_clean");
    qam_noisy = find_case("qam_noisy");
    qam_random = find_case("qam_random");
    qam_table16 = find_case("qam_table16");
    qpsk_57 = find_case("qpsk_57");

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

    // both reset tables as the model gives them
    check_table(1'b0, case_trellis[qpsk_57]);
    check_table(1'b1, case_trellis[qam_clean]);

    // the reset table on lane 0 back to back, and a QPSK block then 16-QAM blocks with gaps on
    // lane 1, which changes tables in between
    $display("16-QAM reset table, QPSK to 16-QAM on lane 1");
    fork
      begin
        play(0, qam_clean, 0, 0, 1'b1);
        play(0, qam_noisy, 0, 2, 1'b1);
        play(0, qam_random, 0, 4);
      end
      begin
        play(1, qpsk_57, 3, 1, 1'b1);
        play(1, qam_random, 3, 3, 1'b1);
        play(1, qam_clean, 0, 5);
      end
    join
    wait_quiet();

    // a sixteen-state table through the write port, then a 16-QAM block on each lane
    $display("16-QAM sixteen-state table");
    write_table(1'b1, case_trellis[qam_table16]);
    check_table(1'b1, case_trellis[qam_table16]);
    fork
      play(0, qam_table16, 2, 6);
      play(1, qam_table16, 0, 7);
    join
    wait_quiet();

    // the reset table written back, then 16-QAM on lane 0 while lane 1 decodes QPSK
    $display("reset table written back, QPSK beside 16-QAM");
    write_table(1'b1, case_trellis[qam_clean]);
    check_table(1'b1, case_trellis[qam_clean]);
    fork
      play(0, qam_noisy, 1, 1);
      play(1, qpsk_57, 0, 0);
    join
    wait_quiet();

    // figures of the 16-QAM blocks
    begin
      longint latency_ext;
      longint latency_done;
      latency_ext  = 0;
      latency_done = 0;
      foreach (done_cycle[serial]) begin
        if (serial_qam[serial] && last_beat_cycle.exists(
                serial
            ) && ext_last_cycle.exists(
                serial
            )) begin
          if (ext_last_cycle[serial] - last_beat_cycle[serial] > latency_ext)
            latency_ext = ext_last_cycle[serial] - last_beat_cycle[serial];
          if (done_cycle[serial] - ext_last_cycle[serial] > latency_done)
            latency_done = done_cycle[serial] - ext_last_cycle[serial];
        end
      end
      $display(
          "16-QAM: last step in to last beat at most %0d cycles, last beat to the CRC result %0d",
          latency_ext, latency_done);
    end

    // drops of 16-QAM packets, whose payload takes 96 words
    $display("packet drops");
    begin
      int drop_list[$];
      int qam_cases[3] = '{qam_clean, qam_noisy, qam_random};
      for (int index = 0; index < DropBlocks; index++) drop_list.push_back(qam_cases[index%3]);
      drop_cases(drop_list);
    end

    check(qam_blocks_checked == 8 + 2 * DropBlocks, $sformatf(
          "%0d 16-QAM blocks checked", qam_blocks_checked));
    check(blocks_checked == 10 + 2 * DropBlocks, $sformatf("%0d blocks checked", blocks_checked));
    check(qam_packets_checked > 0 && packets_checked > qam_packets_checked, $sformatf(
          "%0d packets, %0d of 16-QAM", packets_checked, qam_packets_checked));
    check(saturated_app_values > 0, "no code symbol value at 1023");
    $display("%0d blocks, %0d packets, %0d dropped, %0d checks, %0d errors", blocks_checked,
             packets_checked, packets_dropped, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED, %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
