  localparam int Symbols = 16;
  localparam int AppW = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClockPeriod / 2) clk = ~clk;

  // a falling edge of the asynchronous reset before the first clock edge
  initial #1 rst_n = 1'b0;

  logic         sch_flush = 1'b0;
  logic [  1:0] ilv_dec_valid;
  wire  [  1:0] ilv_dec_ready;
  logic [ 31:0] ilv_dec_data;
  logic [  1:0] ilv_dec_first;
  logic [  1:0] ilv_dec_last;
  logic [  5:0] ilv_dec_user;
  logic [  1:0] ilv_dec_mode;
  logic         ctl_trellis_wr_valid;
  logic         ctl_trellis_table;
  logic [  3:0] ctl_trellis_state;
  logic [  2:0] ctl_trellis_branch;
  logic [ 15:0] ctl_trellis_wdata;
  wire  [ 31:0] dec_trellis_rdata;
  wire  [  1:0] dec_ext_valid;
  wire  [ 19:0] dec_ext_step;
  wire  [ 31:0] dec_ext_data;
  wire  [319:0] dec_app_data;
  wire  [  5:0] dec_ext_user;
  wire  [  1:0] dec_ext_last;
  wire  [  1:0] dec_done_valid;
  wire  [  5:0] dec_done_user;
  wire  [  1:0] dec_done_crc;
  logic [  1:0] sch_rel_valid;
  logic [  1:0] sch_rel_send;
  logic [ 63:0] sch_rel_header;
  wire          dec_bits_idle;
  wire          dec_bits_valid;
  logic         sch_dec_drop;
  wire          dec_perr;
  wire          m_axis_bits_tvalid;
  logic         m_axis_bits_tready;
  wire  [ 31:0] m_axis_bits_tdata;
  wire          m_axis_bits_tlast;

  // device under test

  pfd_dec u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sch_flush           (sch_flush),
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
      .dec_app_data        (dec_app_data),
      .dec_ext_user        (dec_ext_user),
      .dec_ext_last        (dec_ext_last),
      .dec_done_valid      (dec_done_valid),
      .dec_done_user       (dec_done_user),
      .dec_done_crc        (dec_done_crc),
      .sch_rel_valid       (sch_rel_valid),
      .sch_rel_send        (sch_rel_send),
      .sch_rel_header      (sch_rel_header),
      .dec_bits_idle       (dec_bits_idle),
      .dec_bits_valid      (dec_bits_valid),
      .sch_dec_drop        (sch_dec_drop),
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

  // vectors of the bit-true model, one folder per case, each read by read_case
  string case_name[CasesMax];
  int case_count = 0;
  logic [15:0] case_trellis[CasesMax][TableEntries];
  logic [15:0] file_trellis[TableEntries];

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
      case_name[case_count] = name;
      $readmemh({folder, "/trellis.hex"}, file_trellis);
      case_trellis[case_count] = file_trellis;
      read_case(folder);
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
  bit hold_decisions = 1'b0;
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
    block_started(block);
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
      ilv_dec_data[16*lane+:16] = step_input(case_index, step);
      ilv_dec_first[lane] = step == 0;
      ilv_dec_last[lane] = step == Steps - 1;
      ilv_dec_user[3*lane+:3] = block.user[2:0];
      ilv_dec_mode[lane] = block_mode(case_index, mode);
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

  // extrinsic values, step by step
  always @(posedge clk) begin : ext_monitor
    block_t block;
    int step;
    if (rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (dec_ext_valid[lane]) begin
          if (ext_queue[lane].size() == 0) begin
            check(0, $sformatf("lane %0d: extrinsic beat with no block in flight", lane));
          end else begin
            block = ext_queue[lane][0];
            step  = int'(dec_ext_step[10*lane+:10]);
            check_step(lane, block, step);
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
            check(dec_done_crc[lane] == expected_crc(block.case_index), $sformatf(
                  "lane %0d %s: crc %0d, expected %0d",
                  lane,
                  case_name[block.case_index],
                  dec_done_crc[lane],
                  expected_crc(block.case_index)
                  ));
            done_cycle[block.serial] = cycle;
            blocks_checked++;
            block_checked(block);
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
    sch_dec_drop   = 1'b0;
    forever begin
      released.delete();
      released_user.delete();
      @(negedge clk);
      // a drop case makes its own decisions meanwhile
      if (hold_decisions) continue;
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
  bit packet_shown = 1'b0;
  int packets_dropped = 0;

  initial begin
    m_axis_bits_tready = 1'b0;
    forever begin
      @(negedge clk);
      m_axis_bits_tready = $urandom_range(99) < ReadyPercent;
    end
  end

  always @(posedge clk) begin : packet_monitor
    packet_t packet;
    int words;
    // the header of the oldest expected packet has been valid on the port
    if (rst_n && m_axis_bits_tvalid) packet_shown = 1'b1;
    if (rst_n && m_axis_bits_tvalid && m_axis_bits_tready) begin
      packet_words.push_back(m_axis_bits_tdata);
      if (m_axis_bits_tlast) begin
        if (packet_queue.size() == 0) begin
          check(0, "packet with no release");
        end else begin
          packet = packet_queue.pop_front();
          words  = payload_words(packet.case_index);
          check(packet_words.size() == words + 1, $sformatf(
                "%s: packet of %0d words, expected %0d",
                case_name[packet.case_index],
                packet_words.size(),
                words + 1
                ));
          check(packet_words[0] == packet.header, $sformatf(
                "packet header %h, expected %h", packet_words[0], packet.header));
          for (int index = 1; index < packet_words.size() && index <= words; index++) begin
            check(packet_words[index] === payload_word(packet.case_index, index - 1), $sformatf(
                  "%s payload word %0d: %h, expected %h",
                  case_name[packet.case_index],
                  index - 1,
                  packet_words[index],
                  payload_word(packet.case_index, index - 1)
                  ));
          end
          packets_checked++;
          packet_checked(packet);
        end
        packet_words.delete();
        packet_shown = 1'b0;
      end
    end
    // a drop removes every expected packet whose header has not been valid, the packets released
    // in this cycle included
    if (rst_n && sch_dec_drop) begin
      while (packet_queue.size() > int'(packet_shown)) begin
        void'(packet_queue.pop_back());
        packets_dropped++;
      end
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

  // decisions made by a drop case while hold_decisions is set, one lane per cycle at a falling edge
  task automatic release_block(input int lane, input bit send);
    block_t  block;
    packet_t packet;
    block = decide_queue[lane].pop_front();
    void'(decide_cycle[lane].pop_front());
    sch_rel_valid[lane] = 1'b1;
    sch_rel_send[lane] = send;
    sch_rel_header[32*lane+:32] = $urandom();
    if (send) begin
      packet.case_index = block.case_index;
      packet.header = sch_rel_header[32*lane+:32];
      packet_queue.push_back(packet);
    end
  endtask

  task automatic wait_decoded(input int lane, input int blocks);
    int waited = 0;
    do begin
      @(negedge clk);
      sch_rel_valid = 2'b00;
      waited++;
      if (waited > 20000) $fatal(1, "lane %0d: no decoded block after %0d cycles", lane, waited);
    end while (decide_queue[lane].size() < blocks || packet_queue.size() != 0 || !dec_bits_idle);
  endtask

  // Packet A of one lane is on the port with some of its words taken, B of the other lane waits
  // behind it, and C of A's lane is released in the cycle of the drop. A must be completed, B and C
  // never appear, and the port is idle once A has left.
  task automatic drop_behind_packet(input int lane, input int words_taken);
    int dropped_before;
    int checked_before;
    int waited;
    logic [31:0] header_a;
    wait_decoded(lane, 2);
    wait_decoded(1 - lane, 1);
    release_block(lane, 1'b1);
    header_a = sch_rel_header[32*lane+:32];
    @(negedge clk);
    sch_rel_valid = 2'b00;
    release_block(1 - lane, 1'b1);
    @(negedge clk);
    sch_rel_valid = 2'b00;
    waited = 0;
    while (!packet_shown || packet_words.size() < words_taken) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "packet A not on the port after %0d cycles", waited);
    end
    check(packet_queue.size() == 2 && packet_queue[0].header == header_a, $sformatf(
          "%0d packets expected before the drop", packet_queue.size()));
    dropped_before = packets_dropped;
    checked_before = packets_checked;
    release_block(lane, 1'b1);
    sch_dec_drop = 1'b1;
    @(negedge clk);
    sch_dec_drop  = 1'b0;
    sch_rel_valid = 2'b00;
    check(packets_dropped - dropped_before == 2, $sformatf(
          "drop after %0d words of A: %0d packets dropped, expected 2",
          words_taken,
          packets_dropped - dropped_before
          ));
    waited = 0;
    while (packets_checked == checked_before) begin
      check(!dec_bits_idle, "dec_bits_idle high while packet A is on the port");
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "packet A not completed after %0d cycles", waited);
    end
    check(dec_bits_idle, "dec_bits_idle low after packet A left");
    check(packet_queue.size() == 0, "packets still expected after the drop");
  endtask

  // A packet released into an idle port and dropped some cycles later, which removes it unless
  // its header has been valid by then. Returns whether it was dropped.
  task automatic drop_after_release(input int lane, input int delay, output bit dropped);
    int dropped_before;
    wait_decoded(lane, 1);
    dropped_before = packets_dropped;
    release_block(lane, 1'b1);
    for (int cycle_index = 0; cycle_index < delay; cycle_index++) begin
      @(negedge clk);
      sch_rel_valid = 2'b00;
    end
    sch_dec_drop = 1'b1;
    @(negedge clk);
    sch_dec_drop = 1'b0;
    sch_rel_valid = 2'b00;
    dropped = packets_dropped != dropped_before;
    if (dropped)
      check(dec_bits_idle, $sformatf("dec_bits_idle low after a drop %0d cycles late", delay));
  endtask

  // a drop with nothing released changes nothing
  task automatic drop_idle();
    wait_quiet();
    @(negedge clk);
    sch_dec_drop = 1'b1;
    @(negedge clk);
    sch_dec_drop = 1'b0;
    check(dec_bits_idle && !m_axis_bits_tvalid, "a drop with no packet left the port busy");
  endtask

  // the drop cases on two lanes that decode the given blocks meanwhile
  task automatic drop_cases(input int cases[$]);
    int dropped;
    int completed;
    bit was_dropped;
    int checked_before;
    drop_idle();
    hold_decisions = 1'b1;
    sch_rel_valid  = 2'b00;
    fork
      foreach (cases[index]) play(0, cases[index], 2, -1, index + 1 < cases.size());
      foreach (cases[index]) play(1, cases[cases.size()-1-index], 0, -1, index + 1 < cases.size());
      begin
        foreach (DropWordsTaken[index]) drop_behind_packet(index % 2, DropWordsTaken[index]);
        dropped   = 0;
        completed = 0;
        for (int delay = 0; delay <= DropDelayMax; delay++) begin
          drop_after_release(delay % 2, delay, was_dropped);
          if (was_dropped) dropped++;
          else completed++;
        end
        check(dropped > 0 && completed > 0, $sformatf(
              "late drops: %0d dropped and %0d completed, expected some of each", dropped, completed
              ));
        @(negedge clk);
        sch_rel_valid  = 2'b00;
        hold_decisions = 1'b0;
        checked_before = packets_checked;
      end
    join
    wait_quiet();
    check(packets_checked > checked_before, "no packet after the drops");
  endtask

  // Flush as the scheduler drives it: high for FlushCycles cycles with the packer idle, the step
  // sources stopping one cycle later as the interleaver's do. Every block in flight is forgotten.
  task automatic flush_dut();
    @(negedge clk);
    check(dec_bits_idle, "the packer is busy at a flush");
    sch_flush = 1'b1;
    @(negedge clk);
    abort_drivers = 1'b1;
    ilv_dec_valid = 2'b00;
    repeat (FlushCycles - 1) @(negedge clk);
    sch_flush = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      ext_queue[lane].delete();
      done_queue[lane].delete();
      decide_queue[lane].delete();
      decide_cycle[lane].delete();
      for (int index = 0; index < Steps; index++) seen[lane][index] = 1'b0;
      seen_count[lane] = 0;
    end
    abort_drivers = 1'b0;
  endtask

  task automatic wait_decided(input int blocks);
    int waited = 0;
    while (decide_queue[0].size() < blocks || decide_queue[1].size() < blocks) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) $fatal(1, "%0d blocks per lane not decoded after %0d cycles", blocks, waited);
    end
  endtask

  // table access
  task automatic write_table(input bit table_index, input logic [15:0] words[TableEntries]);
    for (int entry = 0; entry < TableEntries; entry++) begin
      @(negedge clk);
      ctl_trellis_wr_valid = 1'b1;
      ctl_trellis_table = table_index;
      ctl_trellis_state = entry[6:3];
      ctl_trellis_branch = entry[2:0];
      ctl_trellis_wdata = words[entry] | TableWriteOnes;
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
      @(posedge clk);
      #1;
      check(dec_trellis_rdata[table_index*16+:16] == (words[entry] & TableReadMask), $sformatf(
            "table %0d entry %0d reads %h, expected %h",
            table_index,
            entry,
            dec_trellis_rdata[table_index*16+:16],
            words[entry]
            ));
    end
  endtask
