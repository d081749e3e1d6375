  // reset, register, interrupt and parity tests, run with +ctl_test=NAME

  localparam logic [11:0] AddrTimeout = 12'h018;
  localparam logic [11:0] AddrWatchdog = 12'h01c;
  localparam logic [11:0] AddrDesc0 = 12'h020;
  localparam logic [11:0] AddrDesc1 = 12'h024;
  localparam logic [11:0] AddrPermData = 12'h054;
  localparam logic [11:0] AddrCntJobs = 12'h070;
  localparam logic [11:0] AddrCntCrcFail = 12'h074;
  localparam logic [11:0] AddrCntPivot = 12'h078;
  localparam logic [11:0] AddrCntSat = 12'h07c;
  localparam logic [11:0] AddrCntRefused = 12'h080;
  localparam logic [11:0] AddrCntFailed = 12'h084;
  localparam logic [11:0] AddrCyclesLast = 12'h088;
  localparam logic [11:0] AddrCyclesMax = 12'h08c;
  localparam int CtlIrqRecord = 0;
  localparam int CtlIrqPush = 1;
  localparam int CtlIrqTable = 2;
  localparam int CtlIrqParity = 3;
  localparam int CtlIrqPivot = 4;
  localparam int CtlIrqFailed = 6;
  localparam logic [6:0] CtlIrqFixedBits = 7'h6f;
  localparam int CtlDetectSlack = 16;
  localparam int CtlPacketSlack = 8;
  localparam int CtlWaitLimit = 400000;

  string ctl_test = "";
  int ctl_resets = 0;
  bit ctl_quiet_checks = 1'b0;

  // every ready and valid output of the block, low in reset
  function automatic string ctl_loud_outputs();
    string loud = "";
    if (s_axi_awready !== 1'b0) loud = {loud, " awready"};
    if (s_axi_wready !== 1'b0) loud = {loud, " wready"};
    if (s_axi_arready !== 1'b0) loud = {loud, " arready"};
    if (s_axi_bvalid !== 1'b0) loud = {loud, " bvalid"};
    if (s_axi_rvalid !== 1'b0) loud = {loud, " rvalid"};
    for (int port = 0; port < Ports; port++) begin
      if (in_ready[port] !== 1'b0) loud = {loud, $sformatf(" tready of input %0d", port)};
    end
    if (m_axis_bits_tvalid !== 1'b0) loud = {loud, " m_axis_bits_tvalid"};
    if (m_axis_status_tvalid !== 1'b0) loud = {loud, " m_axis_status_tvalid"};
    if (irq !== 1'b0) loud = {loud, " irq"};
    return loud;
  endfunction

  // at once when reset is asserted, and on both clock edges while it is held
  always @(negedge rst_n) begin
    if (ctl_quiet_checks) begin
      #0.2;
      check(ctl_loud_outputs() == "", {"just after rst_n fell, high:", ctl_loud_outputs()});
    end
  end

  always @(clk) begin
    if (ctl_quiet_checks && !rst_n) begin
      #0.1;
      if (!rst_n) check(ctl_loud_outputs() == "", {"while rst_n is low, high:", ctl_loud_outputs()});
    end
  end

  task automatic ctl_assert_reset(input int cycles);
    @(posedge clk);
    #0.7 rst_n = 1'b0;
    ctl_resets++;
    $display("%0d: reset %0d asserted", cycle, ctl_resets);
    repeat (cycles) @(negedge clk);
  endtask

  // jobs pushed since the start, whatever resets came between
  int ctl_jobs_pushed = 0;

  // testbench state that a reset of the block discards; the next take is the next job pushed
  task automatic ctl_forget_traffic();
    for (int port = 0; port < Ports; port++) begin
      port_beats[port].delete();
      port_owner[port].delete();
      port_go[port] = 1'b0;
    end
`ifndef TB_TOP_NO_TAPS
    take_next = ctl_jobs_pushed;
    retire_next = taken_jobs.size();
`endif
    packet_now.delete();
    status_word = 0;
    status_valid_noted = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_rready = 1'b0;
    axil_busy = 1'b0;
  endtask

  // a block of random beats with the given number on every port
  task automatic ctl_queue_stray_block(input logic [15:0] number);
    int length;
    int unsigned random_state = 32'h5a5a_1234 ^ number;
    for (int port = 0; port < Ports; port++) begin
      length = (port == EstPort) ? EstBeats : StrayPrefix + PFD_N;
      for (int beat = 0; beat < length; beat++) begin
        random_state = next_random(random_state);
        port_beats[port].push_back({
                                   random_state & (port == EstPort ? 32'h00ff_ffff : 32'hffff_ffff),
                                   beat == 0 ? start_tuser(number) : 25'd0,
                                   beat == length - 1
                                   });
        port_owner[port].push_back(-1);
      end
    end
  endtask

  // Releases reset at a falling edge with a write and a read on the register port and a start
  // beat on every input port already offered, and checks that each is accepted on the first
  // transfer edge. Both output streams are ready from the release, and nothing may leave on them.
  // The start beats open a block with no job queued, which is taken whole. A release elsewhere in
  // the low phase of clk gives the time to the first sample, 0.1 ns before the next rising edge.
  task automatic ctl_release(input logic [15:0] number, input logic [11:0] write_address,
                             input logic [31:0] write_data, input logic [11:0] read_address,
                             input logic [31:0] read_expected,
                             input realtime first_sample = SampleDelay);
    int aw_edge = 0;
    int w_edge = 0;
    int ar_edge = 0;
    int b_edge = 0;
    int r_edge = 0;
    int port_edge[Ports];
    int stalls_before[Ports];
    logic [1:0] write_response = 2'bxx;
    logic [1:0] read_response = 2'bxx;
    logic [31:0] read_data = 32'hx;
    string misfits = "";
    string output_beats = "";
    ctl_queue_stray_block(number);
    for (int port = 0; port < Ports; port++) begin
      port_edge[port] = 0;
      stalls_before[port] = port_stalls[port];
      port_go[port] = 1'b1;
      in_valid[port] = 1'b1;
      {in_data[port], in_user[port], in_last[port]} = port_beats[port][0];
    end
    axil_busy = 1'b1;
    s_axi_awvalid = 1'b1;
    s_axi_awaddr = write_address;
    s_axi_wvalid = 1'b1;
    s_axi_wdata = write_data;
    s_axi_wstrb = 4'hf;
    s_axi_bready = 1'b1;
    s_axi_arvalid = 1'b1;
    s_axi_araddr = read_address;
    s_axi_rready = 1'b1;
    force m_axis_bits_tready = 1'b1;
    force m_axis_status_tready = 1'b1;
    rst_n = 1'b1;
    for (int edges = 1; edges <= 40; edges++) begin
      #(edges == 1 ? first_sample : SampleDelay);
      misfits = {misfits, release_misfits(edges)};
      if (m_axis_bits_tvalid !== 1'b0 || m_axis_status_tvalid !== 1'b0) begin
        output_beats = {output_beats, $sformatf(" edge %0d: bits %b status %b", edges,
                                                m_axis_bits_tvalid, m_axis_status_tvalid)};
      end
      if (s_axi_awvalid && s_axi_awready && aw_edge == 0) aw_edge = edges;
      if (s_axi_wvalid && s_axi_wready && w_edge == 0) w_edge = edges;
      if (s_axi_arvalid && s_axi_arready && ar_edge == 0) ar_edge = edges;
      if (s_axi_bvalid && s_axi_bready && b_edge == 0) begin
        b_edge = edges;
        write_response = s_axi_bresp;
      end
      if (s_axi_rvalid && s_axi_rready && r_edge == 0) begin
        r_edge = edges;
        read_response = s_axi_rresp;
        read_data = s_axi_rdata;
      end
      for (int port = 0; port < Ports; port++) begin
        if (in_valid[port] && in_ready[port] && port_edge[port] == 0) port_edge[port] = edges;
      end
      @(negedge clk);
      if (aw_edge > 0) s_axi_awvalid = 1'b0;
      if (w_edge > 0) s_axi_wvalid = 1'b0;
      if (ar_edge > 0) s_axi_arvalid = 1'b0;
      if (b_edge > 0) s_axi_bready = 1'b0;
      if (r_edge > 0) s_axi_rready = 1'b0;
    end
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    axil_busy = 1'b0;
    release m_axis_bits_tready;
    release m_axis_status_tready;
    check(misfits == "", {"outputs after the release of reset:", misfits});
    check(output_beats == "", {"a beat offered on an output stream after the release of reset:",
                               output_beats});
    check(aw_edge == FirstTransferEdge && w_edge == FirstTransferEdge, $sformatf(
          "write offered at the release of reset: address taken on edge %0d, data on edge %0d, expected %0d",
          aw_edge,
          w_edge,
          FirstTransferEdge
          ));
    check(ar_edge == FirstTransferEdge, $sformatf(
          "read offered at the release of reset taken on edge %0d, expected %0d", ar_edge, FirstTransferEdge
          ));
    check(b_edge > FirstTransferEdge && write_response === RespOkay, $sformatf(
          "first write %03h: response %0d on edge %0d", write_address, write_response, b_edge));
    check(r_edge > FirstTransferEdge && read_response === RespOkay && read_data === read_expected, $sformatf(
          "first read %03h in the cycle of the first write: %h (response %0d), expected %h",
          read_address,
          read_data,
          read_response,
          read_expected
          ));
    for (int port = 0; port < Ports; port++) begin
      check(port_edge[port] == FirstTransferEdge, $sformatf(
            "start beat offered on input %0d at the release of reset taken on edge %0d, expected %0d",
            port,
            port_edge[port],
            FirstTransferEdge
            ));
    end
    $display("%0d: after reset %0d: aw %0d w %0d ar %0d b %0d r %0d, inputs %0d %0d %0d %0d %0d",
             cycle, ctl_resets, aw_edge, w_edge, ar_edge, b_edge, r_edge, port_edge[0],
             port_edge[1], port_edge[2], port_edge[3], port_edge[4]);

    // no job is queued, so the block goes without backpressure after the first transfer edge
    while (!sources_idle()) @(negedge clk);
    for (int port = 0; port < Ports; port++) begin
      check(port_stalls[port] - stalls_before[port] == FirstTransferEdge - 1, $sformatf(
            "input %0d held off the block sent after reset for %0d cycles, expected %0d",
            port,
            port_stalls[port] - stalls_before[port],
            FirstTransferEdge - 1
            ));
      port_go[port] = 1'b0;
    end
  endtask

  // what reset leaves in the registers; CTRL was written by the first access
  task automatic ctl_reset_values(input logic [31:0] ctrl);
    read_expect(AddrId, IdValue, 32'hffff_ffff, "ID after reset");
    read_expect(AddrCtrl, ctrl, 32'hffff_ffff, "CTRL after reset and the first write");
    read_expect(AddrStatus, 32'd0, 32'hffff_ffff, "STATUS after reset");
    read_expect(AddrIrqStatus, 32'd0, 32'hffff_ffff, "IRQ_STATUS after reset");
    read_expect(AddrIrqEnable, 32'd0, 32'hffff_ffff, "IRQ_ENABLE after reset");
    read_expect(AddrTimeout, 32'd0, 32'hffff_ffff, "TIMEOUT after reset");
    read_expect(AddrWatchdog, 32'd0, 32'hffff_ffff, "WATCHDOG after reset");
    for (int index = 0; index < 6; index++) begin
      read_expect(AddrDesc0 + 12'(4 * index), 32'd0, 32'hffff_ffff, $sformatf(
                  "DESC%0d after reset", index));
    end
    read_expect(AddrPushCount, 32'd0, 32'hffff_ffff, "PUSH_COUNT after reset");
    read_expect(AddrPivotFloor, 32'd64, 32'hffff_ffff, "PIVOT_FLOOR after reset");
    read_expect(AddrPermCtrl, 32'd0, 32'hffff_ffff, "PERM_CTRL after reset");
    read_expect(AddrPermValid, 32'd0, 32'h0000_ffff, "PERM_VALID after reset");
    read_expect(AddrTrellisAddr, 32'd0, 32'hffff_ffff, "TRELLIS_ADDR after reset");
    read_expect(AddrCntJobs, 32'd0, 32'hffff_ffff, "CNT_JOBS after reset");
    read_expect(AddrCntCrcFail, 32'd0, 32'hffff_ffff, "CNT_CRC_FAIL after reset");
    read_expect(AddrCntPivot, 32'd0, 32'hffff_ffff, "CNT_PIVOT after reset");
    read_expect(AddrCntSat, 32'd0, 32'hffff_ffff, "CNT_SAT after reset");
    read_expect(AddrCntRefused, 32'd0, 32'hffff_ffff, "CNT_REFUSED after reset");
    read_expect(AddrCntFailed, 32'd0, 32'hffff_ffff, "CNT_FAILED after reset");
    read_expect(AddrCyclesLast, 32'd0, 32'hffff_ffff, "CYCLES_LAST after reset");
    read_expect(AddrCyclesMax, 32'd0, 32'hffff_ffff, "CYCLES_MAX after reset");
    check(irq === 1'b0, "irq high after reset");
  endtask

  // irq against IRQ_STATUS and IRQ_ENABLE, two cycles after the last write; bit 4 depends on
  // when a pass clamps, so it is compared only where a test reads it on purpose
  task automatic ctl_irq_expect(input logic [6:0] status, input logic [6:0] enable,
                                input string what);
    repeat (2) @(negedge clk);
    read_expect(AddrIrqStatus, 32'(status), 32'(CtlIrqFixedBits), {"IRQ_STATUS ", what});
    check(irq === |(status & enable), $sformatf(
          "%s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", what, irq, status, enable));
  endtask

  // register lines of the vectors, one job at a time
  int ctl_line = 0;

  // with hold_push the job's lines are played up to its PUSH write, which is left to the caller
  task automatic ctl_play_job(input bit hold_push = 1'b0);
    logic [31:0] data;
    logic [1:0] response;
    int polls;
    bit pushed = 1'b0;
    while (ctl_line < register_lines && !pushed) begin
      if (hold_push && register_kind[ctl_line] == LineWrite &&
          register_address[ctl_line] == AddrPush) begin
        return;
      end
      if (register_kind[ctl_line] == LineWrite) begin
        write_expect(register_address[ctl_line], register_data[ctl_line], 4'hf, RespOkay);
        if (register_address[ctl_line] == AddrPush) begin
          pushes++;
          ctl_jobs_pushed++;
          pushed = 1'b1;
          $display("%0d: job %0d pushed", cycle, pushes);
        end
      end else if (register_kind[ctl_line] == LineWriteResponse) begin
        write_expect(register_address[ctl_line], register_data[ctl_line], 4'hf,
                     register_mask[ctl_line][1:0]);
      end else if (register_kind[ctl_line] == LineRead) begin
        read_expect(register_address[ctl_line], register_data[ctl_line], register_mask[ctl_line],
                    $sformatf("register line %0d", ctl_line + 1));
      end else if (register_kind[ctl_line] == LineDelay) begin
        repeat (int'(register_data[ctl_line])) @(negedge clk);
      end else if (register_kind[ctl_line] == LineSync) begin
        $fatal(1, "regs.txt line %0d: the control tests play no sync lines", ctl_line + 1);
      end else begin
        polls = 0;
        do begin
          axil_read(register_address[ctl_line], data, response);
          polls++;
        end while (((data & register_mask[ctl_line]) !== register_data[ctl_line]) && polls < PollLimit);
        check(polls < PollLimit, $sformatf(
              "poll of %03h for %h never matched (last %h)",
              register_address[ctl_line],
              register_data[ctl_line],
              data
              ));
      end
      ctl_line++;
    end
  endtask

  // the beats of each job's blocks in the vectors
  int ctl_block_first[Ports][MaxJobs];
  int ctl_block_count[Ports][MaxJobs];
  int ctl_block_base[Ports];

  task automatic ctl_index_blocks();
    int job;
    logic [57:0] beat;
    for (int port = 0; port < Ports; port++) begin
      for (int index = 0; index < MaxJobs; index++) ctl_block_count[port][index] = 0;
      job = -1;
      for (int index = 0; index < port_file[port].size(); index++) begin
        beat = port_file[port][index];
        if (beat[1] && job_of_number.exists(int'(beat[17:2]))) begin
          job = job_of_number[int'(beat[17:2])];
          ctl_block_first[port][job] = index;
        end
        if (job >= 0) ctl_block_count[port][job]++;
      end
    end
  endtask

  task automatic ctl_send_blocks(input int job, input bit antennas, input bit estimates);
    for (int port = 0; port < Ports; port++) begin
      if ((port == EstPort) ? estimates : antennas) begin
        ctl_block_base[port] = port_accepted[port] + port_beats[port].size();
        for (int index = 0; index < ctl_block_count[port][job]; index++) begin
          port_beats[port].push_back(port_file[port][ctl_block_first[port][job]+index]);
          port_owner[port].push_back(port_owner_file[port][ctl_block_first[port][job]+index]);
        end
        port_go[port] = 1'b1;
      end
    end
  endtask

  task automatic ctl_wait_record(input int job);
    int waited = 0;
    while ((records_got <= job || job_packets_got[job] < job_packets_expected[job]) &&
           waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < CtlWaitLimit, $sformatf(
          "job tag %02x: no record after %0d cycles", job_tag[job], CtlWaitLimit));
  endtask

  // headers on m_axis_bits: the tag and cycle of each packet's first beat, and the tag and cycle
  // in which each header word first became valid
  bit ctl_packet_open = 1'b0;
  bit ctl_header_noted = 1'b0;
  int ctl_header_count = 0;
  int ctl_header_tag[$];
  int ctl_header_cycle[$];
  int ctl_valid_tag[$];
  int ctl_valid_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_packet_open <= 1'b0;
      ctl_header_noted = 1'b0;
    end else begin
      if (m_axis_bits_tvalid && !ctl_packet_open && !ctl_header_noted) begin
        ctl_valid_tag.push_back(int'(m_axis_bits_tdata[7:0]));
        ctl_valid_cycle.push_back(cycle);
        ctl_header_noted = 1'b1;
      end
      if (m_axis_bits_tvalid && m_axis_bits_tready) begin
        if (!ctl_packet_open) begin
          ctl_header_tag.push_back(int'(m_axis_bits_tdata[7:0]));
          ctl_header_cycle.push_back(cycle);
          ctl_header_noted = 1'b0;
        end
        ctl_packet_open <= !m_axis_bits_tlast;
      end
    end
  end

  int ctl_flip_cycle = -1;

  always @(posedge clk) begin
    if (pfd_ram_flip_pkg::armed && pfd_ram_flip_pkg::done && ctl_flip_cycle < 0) begin
      ctl_flip_cycle = cycle;
    end
  end

  // reset alone, in mid-traffic, and the first access after each
  task automatic ctl_reset_test();
    int waited;
    int j0 = 0;
    int j1 = 1;
    int j2 = 2;
    int j3 = 3;
    int headers_before;
    int first_beats[Ports];
    bit address_taken;
    bit read_taken;
    string idle;
    if (job_count != 4) $fatal(1, "the reset test needs a case of four jobs");

    // reset at power-up
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    ctl_release(16'(job_number[j3] - 7), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    ctl_reset_values(32'd1);

    // reset alone, after every writable register has left its reset value
    write_expect(AddrPivotFloor, 32'd200, 4'hf, RespOkay);
    write_expect(AddrTrellisAddr, 32'h0000_0731, 4'hf, RespOkay);
    write_expect(AddrPermCtrl, 32'h0000_0013, 4'hf, RespOkay);
    for (int index = 0; index < 6; index++) begin
      write_expect(AddrDesc0 + 12'(4 * index), 32'h0101_0101 * (index + 1), 4'hf, RespOkay);
    end
    write_expect(AddrIrqEnable, 32'h0000_003f, 4'hf, RespOkay);
    ctl_quiet_checks = 1'b1;
    ctl_assert_reset(3);
    ctl_forget_traffic();
    ctl_release(16'(job_number[j3] - 6), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    ctl_reset_values(32'd1);
    trellis_reset_table();

    // mid-traffic: J0's record stalled, J1's packets leaving, J2's blocks arriving on all five
    // inputs and two register transactions open
    write_expect(AddrIrqEnable, 32'd1, 4'hf, RespOkay);
    ctl_play_job();
    ctl_play_job();
    ctl_play_job();
    force m_axis_status_tready = 1'b0;
    ctl_send_blocks(j0, 1'b1, 1'b1);
    ctl_send_blocks(j1, 1'b1, 1'b1);
    waited = 0;
    while (!(m_axis_status_tvalid && port_beats[EstPort].size() == 0) && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(m_axis_status_tvalid === 1'b1, "job 0's record never appeared on m_axis_status");
    ctl_send_blocks(j2, 1'b0, 1'b1);
    headers_before = ctl_header_tag.size();
    waited = 0;
    while (ctl_header_tag.size() == headers_before && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(ctl_header_tag.size() > headers_before,
          "no packet of job 1 left while job 0's record was stalled");
    ctl_send_blocks(j2, 1'b1, 1'b0);
    for (int port = 0; port < Ports; port++) first_beats[port] = port_accepted[port];

    // a write whose data never comes, and a read whose data is not taken
    axil_acquire();
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = AddrIrqEnable;
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = AddrId;
    waited = 0;
    while ((s_axi_awvalid || s_axi_arvalid || !s_axi_rvalid) && waited < 50) begin
      #(SampleDelay);
      address_taken = s_axi_awready;
      read_taken = s_axi_arready;
      @(negedge clk);
      if (address_taken) s_axi_awvalid = 1'b0;
      if (read_taken) s_axi_arvalid = 1'b0;
      waited++;
    end
    check(!s_axi_awvalid && !s_axi_arvalid && s_axi_rvalid,
          "register transactions before the mid-traffic reset were not taken");

    // every port busy
    waited = 0;
    do begin
      idle = "";
      for (int port = 0; port < Ports; port++) begin
        if (!(in_valid[port] && port_accepted[port] - first_beats[port] >= 8 &&
              port_beats[port].size() > 8)) begin
          idle = {idle, $sformatf(" input %0d", port)};
        end
      end
      if (!(m_axis_bits_tvalid && ctl_packet_open)) idle = {idle, " m_axis_bits"};
      if (!m_axis_status_tvalid) idle = {idle, " m_axis_status"};
      if (idle != "") @(negedge clk);
      waited++;
    end while (idle != "" && waited < 20000);
    check(idle == "", {"mid-traffic reset: not busy:", idle});
    $display("%0d: mid-traffic: %0d records, %0d packet headers, inputs at %0d %0d %0d %0d %0d",
             cycle, records_got, ctl_header_tag.size(), port_accepted[0], port_accepted[1],
             port_accepted[2], port_accepted[3], port_accepted[4]);
    ctl_assert_reset(7);
    release m_axis_status_tready;
    ctl_forget_traffic();
    headers_before = ctl_header_tag.size();

    // the first access after the mid-traffic reset opens a block with J3's number, which no
    // job is waiting for
    ctl_release(16'(job_number[j3]), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    ctl_reset_values(32'd1);
    trellis_reset_table();

    // a clean job
    ctl_clean_job_after(j3, headers_before, "the reset");
    repeat (QuietCycles) @(negedge clk);
    check(records_got == j3 + 1, $sformatf("%0d records after the reset, expected one",
                                          records_got - j3));
    read_expect(AddrStatus, 32'd0, 32'h0001_031f, "STATUS after the last record");
    read_expect(AddrPushCount, 32'd1, 32'hffff_ffff, "PUSH_COUNT after one push since reset");
    read_expect(AddrCntJobs, 32'd1, 32'hffff_ffff, "CNT_JOBS after one record since reset");
    ctl_irq_expect(7'h01, 7'h01, "after the record");
  endtask

  // A low pulse of rst_n that starts 0.3 ns into a phase of clk and ends before the next rising
  // edge, so no rising edge sees rst_n low, then the first access as after any reset. After a
  // pulse in the high phase the access is offered from the next falling edge.
  localparam realtime CtlPulseDelay = 0.3ns;
  localparam realtime CtlPulseLow = 0.6ns;
  localparam realtime CtlPulseHigh = 0.9ns;

  task automatic ctl_short_reset(input bit high_phase, input logic [15:0] number);
    realtime width = CtlPulseLow;
    string phase = "low";
    if (high_phase) begin
      width = CtlPulseHigh;
      phase = "high";
    end
    @(negedge clk);
    if (high_phase) @(posedge clk);
    #(CtlPulseDelay) rst_n = 1'b0;
    ctl_resets++;
    $display("%0d: reset %0d, a pulse of %0.1f ns in the %s phase of clk", cycle, ctl_resets, width,
             phase);
    ctl_forget_traffic();
    #(width) rst_n = 1'b1;
    if (high_phase) begin
      @(negedge clk);
      ctl_release(number, AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    end else begin
      ctl_release(number, AddrCtrl, 32'd1, AddrCtrl, 32'd1, SampleDelay - CtlPulseDelay - width);
    end
  endtask

  // short pulses of rst_n after traffic, each followed by the first access, and a clean job
  task automatic ctl_short_reset_test();
    int j0 = 0;
    int j3 = 3;
    int headers_before;
    if (job_count != 4) $fatal(1, "the short reset test needs a case of four jobs");

    // reset at power-up
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    ctl_release(16'(job_number[j3] - 7), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    ctl_reset_values(32'd1);
    ctl_quiet_checks = 1'b1;

    // traffic: J0 decoded, its record raising irq, then J1 and J2 queued without their blocks
    write_expect(AddrIrqEnable, 32'd1, 4'hf, RespOkay);
    ctl_play_job();
    ctl_send_blocks(j0, 1'b1, 1'b1);
    ctl_wait_record(j0);
    ctl_play_job();
    ctl_play_job();
    read_expect(AddrPushCount, 32'd3, 32'hffff_ffff, "PUSH_COUNT before the pulse");
    read_expect(AddrCntJobs, 32'd1, 32'hffff_ffff, "CNT_JOBS before the pulse");
    check(irq === 1'b1, "irq low before the pulse, after job 0's record");

    // a pulse in the low phase, then J3 against the model
    ctl_short_reset(1'b0, 16'(job_number[j3] - 5));
    ctl_reset_values(32'd1);
    headers_before = ctl_header_tag.size();
    ctl_clean_job_after(j3, headers_before, "the pulse");
    read_expect(AddrPushCount, 32'd1, 32'hffff_ffff, "PUSH_COUNT after one push since the pulse");
    read_expect(AddrCntJobs, 32'd1, 32'hffff_ffff, "CNT_JOBS after one record since the pulse");
    ctl_irq_expect(7'h01, 7'h01, "after the record");

    // a pulse in the high phase, with irq high and a counter and a register set
    ctl_short_reset(1'b1, 16'(job_number[j3] - 4));
    ctl_reset_values(32'd1);
    repeat (QuietCycles) @(negedge clk);
    check(records_got == j3 + 1, $sformatf("%0d records after the first pulse, expected one",
                                          records_got - j3));
  endtask

  // one job played alone after a reset, with no packet of any other job seen since then
  task automatic ctl_clean_job_after(input int job, input int headers_before,
                                     input string event_name);
    records_got = job;
    packet_last_job = -1;
    packet_last_iterations = 0;
    pushes = 0;
`ifndef TB_TOP_NO_TAPS
    u_taps.current = job - 1;
`endif
    write_expect(AddrIrqEnable, 32'd1, 4'hf, RespOkay);
    ctl_play_job();
    ctl_send_blocks(job, 1'b1, 1'b1);
    ctl_wait_record(job);
    for (int index = headers_before; index < ctl_header_tag.size(); index++) begin
      check(ctl_header_tag[index] == job_tag[job], $sformatf(
            "packet of job tag %02x at cycle %0d, after %s that ended it",
            ctl_header_tag[index],
            ctl_header_cycle[index],
            event_name
            ));
    end
    check(job_packets_got[job] == job_packets_expected[job], $sformatf(
          "job tag %02x after %s: %0d of %0d packets",
          job_tag[job],
          event_name,
          job_packets_got[job],
          job_packets_expected[job]
          ));
  endtask

  // register access types, push refusal, table write refusal and the interrupt
  // Writes back to back, each offered as soon as the one before is answered, with a read offered
  // in the cycle of the first. Returns the read data and how many writes were answered before it.
  task automatic ctl_writes_with_read(input logic [11:0] write_address, input logic [31:0] write_data,
                                      input int writes, input logic [11:0] read_address,
                                      output logic [31:0] read_data, output int writes_before);
    int answered = 0;
    int issued = 1;
    bit in_flight = 1'b1;
    bit read_done = 1'b0;
    bit address_now;
    bit data_now;
    bit read_now;
    int waited = 0;
    writes_before = -1;
    read_data = 32'hx;
    axil_acquire();
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = write_address;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = write_data;
    s_axi_wstrb   = 4'hf;
    s_axi_bready  = 1'b1;
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = read_address;
    s_axi_rready  = 1'b1;
    while (!(answered == writes && read_done) && waited < 50 * writes) begin
      #(SampleDelay);
      if (s_axi_bvalid && s_axi_bready) begin
        check(s_axi_bresp === RespOkay, $sformatf("write %03h answered %0d", write_address, s_axi_bresp));
        answered++;
        in_flight = 1'b0;
      end
      if (s_axi_rvalid && s_axi_rready && !read_done) begin
        read_done = 1'b1;
        read_data = s_axi_rdata;
        writes_before = answered;
      end
      address_now = s_axi_awvalid && s_axi_awready;
      data_now = s_axi_wvalid && s_axi_wready;
      read_now = s_axi_arvalid && s_axi_arready;
      @(negedge clk);
      waited++;
      if (address_now) s_axi_awvalid = 1'b0;
      if (data_now) s_axi_wvalid = 1'b0;
      if (read_now) s_axi_arvalid = 1'b0;
      if (read_done) s_axi_rready = 1'b0;
      if (!in_flight && issued < writes) begin
        s_axi_awvalid = 1'b1;
        s_axi_wvalid = 1'b1;
        issued++;
        in_flight = 1'b1;
      end
    end
    check(answered == writes && read_done, $sformatf(
          "%0d of %0d writes to %03h answered, read of %03h answered %b", answered, writes,
          write_address, read_address, read_done));
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    axil_busy = 1'b0;
    last_activity = cycle;
  endtask

  task automatic ctl_register_test();
    logic [31:0] data;
    logic [31:0] entry;
    logic [31:0] other;
    logic [31:0] cycles_first;
    logic [31:0] cycles_largest;
    int writes_before;
    logic [1:0] response;
    logic [11:0] address;
    logic [11:0] unmapped[8] = '{12'h044, 12'h048, 12'h068, 12'h06c, 12'h090, 12'h0a0, 12'h0fc, 12'hffc};
    logic [11:0] rw_address[13] = '{
        AddrCtrl,
        AddrIrqEnable,
        AddrTimeout,
        AddrWatchdog,
        AddrDesc0,
        AddrDesc1,
        12'h028,
        12'h02c,
        12'h030,
        12'h034,
        AddrPivotFloor,
        AddrPermCtrl,
        AddrTrellisAddr
    };
    logic [31:0] rw_mask[13] = '{
        32'h0000_0001,
        32'h0000_007f,
        32'hffff_ffff,
        32'hffff_ffff,
        32'hffff_ffff,
        32'h0000_ff0f,
        32'h01ff_01ff,
        32'h01ff_01ff,
        32'h01ff_01ff,
        32'h01ff_01ff,
        32'h0001_ffff,
        32'h0000_001f,
        32'h0000_07f1
    };
    logic [11:0] ro_address[11] = '{
        AddrId,
        AddrStatus,
        AddrPushCount,
        AddrPermValid,
        AddrCntJobs,
        AddrCntCrcFail,
        AddrCntPivot,
        AddrCntSat,
        AddrCntRefused,
        AddrCntFailed,
        AddrCyclesLast
    };
    logic [11:0] wo_address[4] = '{AddrAbort, AddrPush, AddrPermData, AddrPermCommit};
    int j0 = 0;
    int j1 = 1;
    int waited;
    int clamps;
    if (job_count != 17) $fatal(1, "the register test needs a case of 17 jobs");
    clamps = int'(status_expected[PFD_STATUS_BEATS*j0+1][31:16]);
    if (clamps == 0) $fatal(1, "the register test needs a first job whose pass clamps pivots");

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    ctl_quiet_checks = 1'b1;
    ctl_release(16'(job_number[j0] - 9), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    ctl_reset_values(32'd1);
    trellis_reset_table();

    // read-write registers: every field set, reserved bits zero, then cleared
    for (int index = 0; index < 13; index++) begin
      write_expect(rw_address[index], 32'hffff_ffff, 4'hf, RespOkay);
      read_expect(rw_address[index], rw_mask[index], 32'hffff_ffff, "read-write register set");
      write_expect(rw_address[index], 32'd0, 4'hf, RespOkay);
      read_expect(rw_address[index], 32'd0, 32'hffff_ffff, "read-write register cleared");
    end
    check(irq === 1'b0, "irq high with IRQ_STATUS clear");
    write_expect(AddrCtrl, 32'd1, 4'hf, RespOkay);
    write_expect(AddrPivotFloor, 32'd64, 4'hf, RespOkay);

    // the writable cycle register: any write clears it
    write_expect(AddrCyclesMax, 32'hffff_ffff, 4'hf, RespOkay);
    read_expect(AddrCyclesMax, 32'd0, 32'hffff_ffff, "CYCLES_MAX after a write with no record");

    // read-only registers ignore writes
    for (int index = 0; index < 11; index++) begin
      axil_read(ro_address[index], data, response);
      write_expect(ro_address[index], ~data, 4'hf, RespOkay);
      read_expect(ro_address[index], data, 32'hffff_ffff, "read-only register after a write");
    end

    // IRQ_STATUS cannot be set by a write
    write_expect(AddrIrqStatus, 32'hffff_ffff, 4'hf, RespOkay);
    read_expect(AddrIrqStatus, 32'd0, 32'hffff_ffff, "IRQ_STATUS after writing ones");

    // write-only registers read as zero
    for (int index = 0; index < 4; index++) begin
      axil_read(wo_address[index], data, response);
      check(response === RespOkay && data === 32'd0, $sformatf(
            "read of write-only %03h: response %0d, data %h", wo_address[index], response, data));
    end
    write_expect(AddrAbort, 32'h0000_01ff, 4'hf, RespOkay);
    read_expect(AddrStatus, 32'd0, 32'hffff_ffff, "STATUS after an abort of every job, none queued");

    // partial writes and unmapped addresses
    write_expect(AddrCtrl, 32'd0, 4'h1, RespSlvErr);
    read_expect(AddrCtrl, 32'd1, 32'hffff_ffff, "CTRL after a partial write");
    write_expect(AddrIrqEnable, 32'h3f, 4'he, RespSlvErr);
    read_expect(AddrIrqEnable, 32'd0, 32'hffff_ffff, "IRQ_ENABLE after a partial write");
    write_expect(AddrWatchdog, 32'h0000_2000, 4'h3, RespSlvErr);
    read_expect(AddrWatchdog, 32'd0, 32'hffff_ffff, "WATCHDOG after a partial write");
    write_expect(AddrDesc0, 32'hffff_ffff, 4'h0, RespSlvErr);
    read_expect(AddrDesc0, 32'd0, 32'hffff_ffff, "DESC0 after a write without strobes");
    write_expect(AddrPush, 32'd1, 4'h7, RespSlvErr);
    read_expect(AddrPushCount, 32'd0, 32'hffff_ffff, "PUSH_COUNT after a partial write to PUSH");
    read_expect(AddrCntRefused, 32'd0, 32'hffff_ffff, "CNT_REFUSED after a partial write to PUSH");
    for (int index = 0; index < 8; index++) begin
      write_expect(unmapped[index], 32'hffff_ffff, 4'hf, RespSlvErr);
      axil_read(unmapped[index], data, response);
      check(response === RespSlvErr, $sformatf(
            "read of unmapped %03h: response %0d", unmapped[index], response));
    end

    // a table that no job uses takes writes
    write_expect(AddrTrellisAddr, 32'h0000_0011, 4'hf, RespOkay);
    axil_read(AddrTrellisData, other, response);
    write_expect(AddrTrellisData, other ^ 32'h0000_0010, 4'hf, RespOkay);
    read_expect(AddrTrellisData, other ^ 32'h0000_0010, 32'hffff_ffff, "16-QAM entry after a write");
    write_expect(AddrTrellisData, other, 4'hf, RespOkay);
    read_expect(AddrTrellisData, other, 32'hffff_ffff, "16-QAM entry restored");

    // a write and a read offered in the same cycle: the write takes effect first
    ctl_writes_with_read(AddrTrellisData, other ^ 32'h0000_0010, 1, AddrTrellisData, data,
                         writes_before);
    check(data === (other ^ 32'h0000_0010), $sformatf(
          "TRELLIS_DATA read in the cycle of its write gives %h, expected %h", data,
          other ^ 32'h0000_0010));
    write_expect(AddrTrellisData, other, 4'hf, RespOkay);
    write_expect(AddrTrellisAddr, 32'h0000_0000, 4'hf, RespOkay);
    ctl_writes_with_read(AddrTrellisAddr, 32'h0000_0011, 1, AddrTrellisData, data, writes_before);
    check(data === other, $sformatf(
          "TRELLIS_DATA read in the cycle of a TRELLIS_ADDR write gives %h, expected %h", data, other));

    // writes at full rate do not hold a read back
    ctl_writes_with_read(AddrTrellisAddr, 32'h0000_0011, 12, AddrTrellisData, data, writes_before);
    check(data === other && writes_before >= 1 && writes_before <= 2, $sformatf(
          "read among 12 writes gives %h after %0d writes, expected %h after one or two", data,
          writes_before, other));

    // push with a zero antenna mask: refused, bit 1, irq only once enabled
    write_expect(AddrDesc0, 32'h01_0000_ee | 32'(job_number[j0] - 1) << 8, 4'hf, RespOkay);
    write_expect(AddrDesc1, 32'h0000_4000, 4'hf, RespOkay);
    write_expect(12'h028, 32'h0000_0051, 4'hf, RespOkay);
    write_expect(AddrPush, 32'd1, 4'hf, RespSlvErr);
    ctl_irq_expect(7'h02, 7'h00, "after a push with no antenna");
    read_expect(AddrPushCount, 32'd0, 32'hffff_ffff, "PUSH_COUNT after a refused push");
    read_expect(AddrCntRefused, 32'd1, 32'hffff_ffff, "CNT_REFUSED after a push with no antenna");
    read_expect(AddrStatus, 32'd0, 32'h0000_001f, "queue after a refused push");
    write_expect(AddrIrqEnable, 32'h01, 4'hf, RespOkay);
    ctl_irq_expect(7'h02, 7'h01, "with only bit 0 enabled");
    write_expect(AddrIrqEnable, 32'h02, 4'hf, RespOkay);
    ctl_irq_expect(7'h02, 7'h02, "with bit 1 enabled");
    write_expect(AddrIrqStatus, 32'h01, 4'hf, RespOkay);
    ctl_irq_expect(7'h02, 7'h02, "after a one written to a clear bit");
    write_expect(AddrIrqStatus, 32'h02, 4'hf, RespOkay);
    ctl_irq_expect(7'h00, 7'h02, "after bit 1 was cleared");

    // a QPSK job queued: its trellis table refuses writes
    write_expect(AddrIrqEnable, 32'h04, 4'hf, RespOkay);
    ctl_play_job();
    read_expect(AddrIrqStatus, 32'd0, 32'h0000_0010, "IRQ_STATUS bit 4 before any pass");
    write_expect(AddrTrellisAddr, 32'h0000_0010, 4'hf, RespOkay);
    axil_read(AddrTrellisData, entry, response);
    write_expect(AddrTrellisData, entry ^ 32'h0000_0010, 4'hf, RespSlvErr);
    read_expect(AddrTrellisData, entry, 32'hffff_ffff, "QPSK entry after a refused write");
    ctl_irq_expect(7'h04, 7'h04, "after a table write refused for a queued job");
    write_expect(AddrIrqStatus, 32'h04, 4'hf, RespOkay);
    ctl_irq_expect(7'h00, 7'h04, "after bit 2 was cleared");
    write_expect(AddrTrellisAddr, 32'h0000_0011, 4'hf, RespOkay);
    write_expect(AddrTrellisData, other ^ 32'h0000_0010, 4'hf, RespOkay);
    write_expect(AddrTrellisData, other, 4'hf, RespOkay);
    ctl_irq_expect(7'h00, 7'h04, "after writes to the table no job uses");

    // the same job active
    ctl_index_blocks();
    ctl_send_blocks(j0, 1'b1, 1'b1);
    waited = 0;
    do begin
      axil_read(AddrStatus, data, response);
      waited++;
    end while (!data[8] && waited < PollLimit);
    check(data[8] === 1'b1, "STATUS never showed the job processing");
    write_expect(AddrTrellisAddr, 32'h0000_0010, 4'hf, RespOkay);
    write_expect(AddrTrellisData, entry ^ 32'h0000_0010, 4'hf, RespSlvErr);
    read_expect(AddrTrellisData, entry, 32'hffff_ffff, "QPSK entry after a refused write");
    ctl_irq_expect(7'h04, 7'h04, "after a table write refused for an active job");
    write_expect(AddrIrqStatus, 32'h04, 4'hf, RespOkay);

    // its record: bit 0, bit 4 from its clamped pivots, and no bit 6 for an OK or CRC record
    write_expect(AddrIrqEnable, 32'h01, 4'hf, RespOkay);
    ctl_wait_record(j0);
    check(int'(record_words[j0][0][11:8]) <= PFD_ST_CRC, $sformatf(
          "the first job's record has status %0d", record_words[j0][0][11:8]));
    ctl_irq_expect(7'h01, 7'h01, "after the first record");
    read_expect(AddrIrqStatus, 32'h11, 32'h0000_007f, $sformatf(
                "IRQ_STATUS after a job whose last pass clamped %0d pivots", clamps));
    write_expect(AddrIrqEnable, 32'h10, 4'hf, RespOkay);
    repeat (2) @(negedge clk);
    check(irq === 1'b1, "irq low with IRQ_STATUS bit 4 set and enabled");
    write_expect(AddrIrqStatus, 32'h11, 4'hf, RespOkay);
    ctl_irq_expect(7'h00, 7'h10, "after bits 0 and 4 were cleared");
    read_expect(AddrIrqStatus, 32'd0, 32'h0000_007f, "IRQ_STATUS after bits 0 and 4 were cleared");
    cycles_first = record_words[j0][3];
    check(cycles_first != 32'd0, "the first job's record reports zero cycles");
    read_expect(AddrCntJobs, 32'd1, 32'hffff_ffff, "CNT_JOBS after the first record");
    read_expect(AddrCntFailed, 32'd0, 32'hffff_ffff, "CNT_FAILED after an OK or CRC record");
    read_expect(AddrCntRefused, 32'd1, 32'hffff_ffff, "CNT_REFUSED after the first record");
    read_expect(AddrCntPivot, 32'(clamps), 32'hffff_ffff, "CNT_PIVOT after the first record");
    read_expect(AddrCyclesLast, cycles_first, 32'hffff_ffff, "CYCLES_LAST after the first record");
    read_expect(AddrCyclesMax, cycles_first, 32'hffff_ffff, "CYCLES_MAX after the first record");
    write_expect(AddrCyclesMax, 32'h0000_1234, 4'hf, RespOkay);
    read_expect(AddrCyclesMax, 32'd0, 32'hffff_ffff, "CYCLES_MAX after a write");
    read_expect(AddrCyclesLast, cycles_first, 32'hffff_ffff, "CYCLES_LAST after a write to CYCLES_MAX");
    write_expect(AddrIrqEnable, 32'h01, 4'hf, RespOkay);
    write_expect(AddrTrellisData, entry ^ 32'h0000_0010, 4'hf, RespOkay);
    read_expect(AddrTrellisData, entry ^ 32'h0000_0010, 32'hffff_ffff,
                "QPSK entry written after the job retired");
    write_expect(AddrTrellisData, entry, 4'hf, RespOkay);
    read_expect(AddrTrellisData, entry, 32'hffff_ffff, "QPSK entry restored");

    // a full queue: J1 waits for its blocks and 15 INVALID jobs wait behind it
    write_expect(AddrIrqEnable, 32'h02, 4'hf, RespOkay);
    write_expect(AddrIrqStatus, 32'h01, 4'hf, RespOkay);
    for (int job = j1; job < job_count; job++) ctl_play_job();
    read_expect(AddrStatus, 32'd16, 32'h0000_001f, "queue of 16 jobs");
    ctl_irq_expect(7'h00, 7'h02, "with 16 jobs queued");
    write_expect(AddrPush, 32'd1, 4'hf, RespSlvErr);
    ctl_irq_expect(7'h02, 7'h02, "after a push to a full queue");
    read_expect(AddrPushCount, 32'(pushes), 32'hffff_ffff, "PUSH_COUNT after a refused push");
    read_expect(AddrCntRefused, 32'd2, 32'hffff_ffff, "CNT_REFUSED after a push to a full queue");
    read_expect(AddrStatus, 32'd16, 32'h0000_001f, "queue after a refused push");
    write_expect(AddrIrqStatus, 32'h02, 4'hf, RespOkay);
    ctl_irq_expect(7'h00, 7'h02, "after bit 1 was cleared");

    // J1, then 15 INVALID records: bit 6 and CNT_FAILED, and word 3 zero in CYCLES_LAST
    write_expect(AddrIrqEnable, 32'h40, 4'hf, RespOkay);
    status_limit = j1 + 1;
    ctl_send_blocks(j1, 1'b1, 1'b1);
    ctl_wait_record(j1);
    repeat (QuietCycles) @(negedge clk);
    check(records_got == j1 + 1, $sformatf("%0d records with the port held after the second",
                                           records_got));
    ctl_irq_expect(7'h01, 7'h40, "after the second record, with the INVALID records held");
    status_limit = -1;
    ctl_wait_record(job_count - 1);
    repeat (QuietCycles) @(negedge clk);
    check(records_got == job_count, $sformatf(
          "%0d records for %0d jobs taken", records_got, job_count));
    ctl_irq_expect(7'h41, 7'h40, "after the INVALID records");
    cycles_largest = record_words[j1][3];
    for (int job = j1 + 1; job < job_count; job++) begin
      if (record_words[job][3] > cycles_largest) cycles_largest = record_words[job][3];
    end
    read_expect(AddrCntFailed, 32'(job_count - 2), 32'hffff_ffff, "CNT_FAILED after the INVALID records");
    read_expect(AddrCntRefused, 32'd2, 32'hffff_ffff, "CNT_REFUSED at the end");
    read_expect(AddrCyclesLast, record_words[job_count-1][3], 32'hffff_ffff,
                "CYCLES_LAST after an INVALID record");
    read_expect(AddrCyclesMax, cycles_largest, 32'hffff_ffff,
                "CYCLES_MAX, the largest word 3 since it was written");
    write_expect(AddrIrqStatus, 32'h7f, 4'hf, RespOkay);
    ctl_irq_expect(7'h00, 7'h40, "after every bit was cleared");
    for (int index = 0; index < final_address.size(); index++) begin
      read_expect(final_address[index], final_value[index], 32'hffff_ffff, "counter at the end");
    end
    read_expect(AddrStatus, 32'd0, 32'h0001_031f, "STATUS after the last record");
    read_expect(AddrPushCount, 32'(pushes), 32'hffff_ffff, "PUSH_COUNT at the end");
  endtask

  // buffers by kind: a part of the path of their storage arrays
  function automatic string ctl_parity_path(input string kind);
    case (kind)
      "sample": return "u_fft.u_slots.g_ram[";
      "estimate": return "u_sch.u_estfrm.g_slot[";
      "r": return "u_sch.u_buf.u_spectra.g_stream[0].";
      "vbar": return "u_sch.u_buf.u_spectra.g_stream[4].";
      "residual": return "u_ic.u_delay.";
      "y": return "u_sch.u_buf.u_ybuf.u_y_ram.";
      "soft": return "u_sch.u_buf.u_soft.g_soft[";
      "metric": return "u_ilv.g_lane[0].u_lane.g_buf[";
      "softvalue": return "u_ilv.g_lane[0].u_soft.g_buf[";
      "hard": return "u_dec.g_lane[0].u_hd.g_buffer[";
      default: $fatal(1, "no buffer kind %s", kind);
    endcase
    return "";
  endfunction

  // reset, release and the PARITY interrupt alone enabled
  task automatic ctl_parity_start();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    ctl_quiet_checks = 1'b1;
    ctl_release(16'(job_number[0] - 3), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    write_expect(AddrIrqEnable, 32'h08, 4'hf, RespOkay);
    ctl_index_blocks();
  endtask

  // every record in, and the queue empty
  task automatic ctl_parity_end();
    repeat (QuietCycles) @(negedge clk);
    check(records_got == job_count, $sformatf("%0d records for %0d jobs", records_got, job_count));
    read_expect(AddrStatus, 32'd0, 32'h0001_031f, "STATUS after the last record");
  endtask

  // the record of a clean job and all its packets
  task automatic ctl_clean_record(input int job);
    ctl_wait_record(job);
    check(job_packets_got[job] == job_packets_expected[job], $sformatf(
          "job tag %02x: %0d of %0d packets", job_tag[job], job_packets_got[job],
          job_packets_expected[job]));
  endtask

  // The parity error occurs in the cycle after the rising edge that reads the damaged word, the
  // first cycle in which the word is at the array's output.
  function automatic int ctl_parity_failure();
    return ctl_flip_cycle < 0 ? -1 : ctl_flip_cycle + 1;
  endfunction

  task automatic ctl_show_flip();
    $display("%0d: flipped word %0d in %s at cycle %0d", cycle, pfd_ram_flip_pkg::flipped_address,
             pfd_ram_flip_pkg::flipped_path, ctl_flip_cycle);
  endtask

  // a parity error in every kind of buffer, each job followed by a clean one
  task automatic ctl_parity_test();
    string kinds[$] = '{
        "sample", "estimate", "r", "vbar", "y", "soft", "metric", "softvalue", "hard", "residual"
    };
    string chosen;
    string kind;
    int index;
    int flip_cycle;
    int late;
    int skip;
    if (job_count != 2 * kinds.size()) $fatal(1, "the parity test needs %0d jobs", 2 * kinds.size());
    if ($value$plusargs("parity_kinds=%s", chosen)) $display("buffer kinds %s", chosen);

    ctl_parity_start();

    for (int job = 0; job < job_count; job++) begin
      kind  = kinds[job/2];
      index = ctl_valid_tag.size();
      ctl_play_job();
      if (job % 2 == 0 && (chosen == "" || pfd_ram_flip_pkg::contains(chosen, kind))) begin
        ctl_expect_parity(job);
        // The hard decisions are read only while their packet leaves, so that packet has started
        // and is completed. Its stored parity bit is flipped there, so that its data stays right.
        skip = (kind == "hard") ? 8 : 40;
        ctl_flip_cycle = -1;
        pfd_ram_flip_pkg::arm(ctl_parity_path(kind), skip, kind == "hard");
        $display("%0d: job tag %02x: a %s bit of the %s buffer flips at read %0d", cycle,
                 job_tag[job], kind == "hard" ? "parity" : "data", kind, skip + 1);
        ctl_send_blocks(job, 1'b1, 1'b1);
        ctl_wait_record(job);
        check(pfd_ram_flip_pkg::done, $sformatf(
              "job tag %02x: the %s buffer was read %0d times or fewer, nothing flipped",
              job_tag[job],
              kind,
              skip
              ));
        flip_cycle = ctl_parity_failure();
        if (pfd_ram_flip_pkg::done) ctl_show_flip();
        pfd_ram_flip_pkg::disarm();
        for (int header = index; header < ctl_valid_tag.size(); header++) begin
          if (ctl_valid_tag[header] == job_tag[job]) begin
            late = ctl_valid_cycle[header] - flip_cycle;
            check(flip_cycle >= 0 && late <= CtlPacketSlack, $sformatf(
                  "PARITY job tag %02x (%s): a packet header is valid from cycle %0d, %0d cycles after the parity error at cycle %0d",
                  job_tag[job],
                  kind,
                  ctl_valid_cycle[header],
                  late,
                  flip_cycle
                  ));
          end
        end
        // bits 0 and 6 are set by the record
        ctl_irq_expect(7'h49, 7'h08, $sformatf("after the parity error in the %s buffer", kind));
        write_expect(AddrIrqStatus, 32'h49, 4'hf, RespOkay);
        ctl_irq_expect(7'h00, 7'h08, "after bits 6, 3 and 0 were cleared");
      end else begin
        ctl_send_blocks(job, 1'b1, 1'b1);
        ctl_clean_record(job);
      end
    end
    ctl_parity_end();
  endtask

  // permutation banks: one damaged direction rebuilt from the other, and both directions damaged
  localparam int CtlLaneBank = 3;
  localparam int CtlGatherBank = 5;
  localparam int CtlBrokenBank = 7;
  localparam int CtlTableWords = 128;
  localparam logic [31:0] CtlRebuildIrqMask = 32'h0000_000f;

  // The record of a job that fails while it is processed, and only packets that the model would
  // send. With exact fields the model's CRC, pivot and iteration fields stay compared, which holds
  // when every user was decided before the failure.
  task automatic ctl_expect_processed_failure(input int job, input int code, input bit exact_fields);
    int key;
    status_expected[PFD_STATUS_BEATS*job] =
        (status_expected[PFD_STATUS_BEATS*job] & ~32'h0000_0f00) | 32'(code) << 8;
    if (!exact_fields) begin
      status_mask[PFD_STATUS_BEATS*job+1] = 32'h0000_00ff;
      status_mask[PFD_STATUS_BEATS*job+2] = 32'd0;
    end
    status_mask[PFD_STATUS_BEATS*job+3] = 32'd0;
    for (int user = 0; user < 8; user++) begin
      key = 8 * job_tag[job] + user;
      if (packet_start.exists(key)) begin
        aborted_start[key]  = packet_start[key];
        aborted_length[key] = packet_length[key];
        packet_start.delete(key);
      end
    end
    job_packets_expected[job] = 0;
    job_inject[job] = "abort";
  endtask

  task automatic ctl_expect_parity(input int job);
    ctl_expect_processed_failure(job, PFD_ST_PARITY, 1'b0);
  endtask

  // an INVALID record as the model writes one, and no packet
  task automatic ctl_expect_invalid(input int job);
    int word = PFD_STATUS_BEATS * job;
    status_expected[word] =
        (status_expected[word] & ~32'h0000_0f00) | 32'(PFD_ST_INVALID) << 8;
    status_expected[word+1] = status_expected[word+1] & 32'h0000_00ff;
    status_expected[word+2] = 32'd0;
    status_expected[word+3] = 32'd0;
    for (int index = 0; index < PFD_STATUS_BEATS; index++) status_mask[word+index] = 32'hffff_ffff;
    for (int user = 0; user < 8; user++) packet_start.delete(8 * job_tag[job] + user);
    job_packets_expected[job] = 0;
  endtask

  // packets of a job that start later than the slack after the cycle, or at all with no cycle
  function automatic int ctl_late_packets(input int job, input int first_header,
                                          input int error_cycle);
    int late = 0;
    for (int header = first_header; header < ctl_valid_tag.size(); header++) begin
      if (ctl_valid_tag[header] == job_tag[job] &&
          (error_cycle < 0 || ctl_valid_cycle[header] - error_cycle > CtlPacketSlack)) begin
        $display("job tag %02x: a packet header is valid from cycle %0d", job_tag[job],
                 ctl_valid_cycle[header]);
        late++;
      end
    end
    return late;
  endfunction

  // the job's blocks with the job as owner of their beats, for status word 3
  task automatic ctl_rebuild_send(input int job);
    int index;
    for (int port = 0; port < Ports; port++) begin
      for (int beat = 0; beat < ctl_block_count[port][job]; beat++) begin
        index = ctl_block_first[port][job] + beat;
        port_beats[port].push_back(port_file[port][index]);
        port_owner[port].push_back(port_owner_file[port][index]);
      end
      port_go[port] = 1'b1;
    end
  endtask

  // IRQ_STATUS bits 0 to 3 and irq with only bit 3 enabled, then every bit cleared
  task automatic ctl_rebuild_irq(input logic [31:0] expected, input string what);
    repeat (2) @(negedge clk);
    read_expect(AddrIrqStatus, expected, CtlRebuildIrqMask, {"IRQ_STATUS ", what});
    check(irq === expected[CtlIrqParity], $sformatf(
          "%s: irq %b with IRQ_STATUS bit 3 expected %b", what, irq, expected[CtlIrqParity]));
    write_expect(AddrIrqStatus, 32'h0000_007f, 4'hf, RespOkay);
  endtask

  // Flips bit 0 of the word returned by the given read of the bank after this call, and checks
  // after the job's record that the word lies in the intended direction and that the job sent no
  // packet that started after the read.
  task automatic ctl_rebuild_arm(input int job, input int bank, input int read, input bit inverse);
    ctl_flip_cycle = -1;
    pfd_ram_flip_pkg::arm($sformatf("u_ilv.u_perm.g_bank[%0d].", bank), read - 1, 1'b0);
    $display("%0d: job tag %02x: bank %0d flips a bit of its %s direction at read %0d", cycle,
             job_tag[job], bank, inverse ? "inverse" : "T", read);
  endtask

  task automatic ctl_rebuild_flip_check(input int job, input int bank, input bit inverse,
                                        input int first_header);
    int address = pfd_ram_flip_pkg::flipped_address;
    int late;
    check(pfd_ram_flip_pkg::done, $sformatf(
          "job tag %02x: bank %0d was not read often enough, nothing flipped", job_tag[job], bank));
    if (pfd_ram_flip_pkg::done) begin
      ctl_show_flip();
      check((address >= CtlTableWords) == inverse && address < 2 * CtlTableWords, $sformatf(
            "job tag %02x: the flipped read of bank %0d returned word %0d, outside the %s direction",
            job_tag[job],
            bank,
            address,
            inverse ? "inverse" : "T"
            ));
      late = ctl_late_packets(job, first_header, ctl_parity_failure());
      check(late == 0, $sformatf(
            "PARITY job tag %02x: %0d packets start more than %0d cycles after the parity error at cycle %0d",
            job_tag[job],
            late,
            CtlPacketSlack,
            ctl_parity_failure()
            ));
    end
    pfd_ram_flip_pkg::disarm();
  endtask


  // Jobs run in pairs: a damaged job and the clean one queued behind it, which names the same
  // bank and so waits for the rebuild if it reaches the bank before the rebuild ends.
  task automatic ctl_perm_rebuild_test();
    logic [31:0] valid;
    logic [31:0] data;
    logic [ 1:0] response;
    int first_header;
    int polls;
    string name;
    if (job_count != 8) $fatal(1, "the rebuild test needs a case of eight jobs");

    ctl_parity_start();

    // inverse direction read by a lane
    first_header = ctl_valid_tag.size();
    ctl_play_job();
    ctl_play_job();
    axil_read(AddrPermValid, valid, response);
    check(valid[CtlLaneBank] && valid[CtlGatherBank] && valid[CtlBrokenBank], $sformatf(
          "PERM_VALID %h before the first job, banks %0d, %0d and %0d expected valid",
          valid,
          CtlLaneBank,
          CtlGatherBank,
          CtlBrokenBank
          ));
    ctl_expect_parity(0);
    ctl_rebuild_arm(0, CtlLaneBank, 41, 1'b1);
    ctl_rebuild_send(0);
    ctl_rebuild_send(1);
    ctl_wait_record(0);
    ctl_rebuild_flip_check(0, CtlLaneBank, 1'b1, first_header);
    ctl_rebuild_irq(32'h09, "after the damaged inverse direction");
    read_expect(AddrPermValid, valid, 32'hffff_ffff, "PERM_VALID after one damaged direction");
    ctl_clean_record(1);
    ctl_rebuild_irq(32'h01, "after the job on the rebuilt inverse direction");
    read_expect(AddrPermValid, valid, 32'hffff_ffff, "PERM_VALID after the rebuild");

    // T direction read by the gather, after the lane's 128 reads of the inverse
    first_header = ctl_valid_tag.size();
    ctl_play_job();
    ctl_play_job();
    ctl_expect_parity(2);
    ctl_rebuild_arm(2, CtlGatherBank, CtlTableWords + 41, 1'b0);
    ctl_rebuild_send(2);
    ctl_rebuild_send(3);
    ctl_wait_record(2);
    ctl_rebuild_flip_check(2, CtlGatherBank, 1'b0, first_header);
    ctl_rebuild_irq(32'h09, "after the damaged T direction");
    read_expect(AddrPermValid, valid, 32'hffff_ffff, "PERM_VALID after one damaged direction");
    ctl_clean_record(3);
    ctl_rebuild_irq(32'h01, "after the job on the rebuilt T direction");
    read_expect(AddrPermValid, valid, 32'hffff_ffff, "PERM_VALID after the rebuild");

    // both directions: a word of T and one of the inverse that the lane reads sixth
    first_header = ctl_valid_tag.size();
    ctl_play_job();
    ctl_play_job();
    ctl_expect_parity(4);
    ctl_expect_parity(5);
`ifdef TB_TOP_NO_TAPS
    $fatal(1, "this test writes a macro inside pfd_top, so it needs the unit hierarchy");
`else
    u_dut.u_ilv.u_perm.g_bank[7].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[5][0] =
        ~u_dut.u_ilv.u_perm.g_bank[7].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[5][0];
    u_dut.u_ilv.u_perm.g_bank[7].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0] =
        ~u_dut.u_ilv.u_perm.g_bank[7].u_bank.u_ram.g_macros.g_row[0].g_col[0].g_macro.u_macro.mem[133][0];
`endif
    $display("%0d: bank %0d: bit 0 of words 5 and 133 flipped", cycle, CtlBrokenBank);
    ctl_rebuild_send(4);
    ctl_rebuild_send(5);
    ctl_wait_record(4);
    ctl_wait_record(5);
    check(ctl_late_packets(4, first_header, -1) == 0, $sformatf(
          "PARITY job tag %02x: a packet, its only user found bank %0d damaged at the sixth lane read",
          job_tag[4],
          CtlBrokenBank
          ));
    check(ctl_late_packets(5, first_header, -1) == 0, $sformatf(
          "PARITY job tag %02x: a packet, its only user started on bank %0d after both directions were damaged",
          job_tag[5],
          CtlBrokenBank
          ));
    ctl_rebuild_irq(32'h09, "after the damage to both directions");
    polls = 0;
    do begin
      axil_read(AddrPermValid, data, response);
      polls++;
    end while (data[CtlBrokenBank] !== 1'b0 && polls < PollLimit);
    check(data === (valid & ~(32'd1 << CtlBrokenBank)), $sformatf(
          "PERM_VALID %h after damage to both directions of bank %0d, expected %h",
          data,
          CtlBrokenBank,
          valid & ~(32'd1 << CtlBrokenBank)
          ));
    ctl_expect_invalid(6);
    ctl_play_job();
    ctl_wait_record(6);

    // both rebuilt banks in one job
    ctl_play_job();
    ctl_rebuild_send(7);
    ctl_clean_record(7);
    ctl_rebuild_irq(32'h01, "after the last job");

    ctl_parity_end();
    check(packet_now.size() == 0, $sformatf("%0d words of an unfinished packet", packet_now.size()));

    // the damaged jobs' streams differ from the model's, so the taps are not counted
`ifndef TB_TOP_NO_TAPS
    $display("tap errors, not counted: %0d", u_taps.errors);
`endif
    name = {ctl_test, " ", case_name};
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_top %s: %0d checks, %0d records", name, checks, records_got);
      $finish;
    end else begin
      $display("TEST FAILED tb_top %s: %0d errors of %0d checks", name, errors, checks);
      $fatal(1, "tb_top %s failed", name);
    end
    #10;
  endtask

  // abort and the watchdogs
  localparam int CtlAbortBound = 12000;
  localparam int CtlEightIterations = 70000;
  localparam int CtlProcessingLimit = 8192;
  localparam int CtlInputLimit = 300000;
  localparam int CtlWatchdogStall = 40000;
  localparam int CtlPassMargin = 32;
  localparam int CtlLastBeatWindow = 16;
  localparam int CtlTakeAttempts = 6;
  localparam logic [6:0] CtlRecordIrqs = 7'h41;

  int ctl_abort_cycle = -1;
  bit ctl_unprocessed[MaxJobs];

  // passes since the front transform of the job being processed
  int ctl_passes = 0;
  int ctl_pass_positions = 0;
  int ctl_pass_start = -1;
  int ctl_front_tag = -1;
  int ctl_pass_base = 0;

  int ctl_take_cycle = -1;
  int ctl_abort_pulse = -1;

`ifndef TB_TOP_NO_TAPS
  always @(posedge clk) begin
    if (rst_n && u_dut.sch_job_take) ctl_take_cycle = cycle;
    if (rst_n && u_dut.ctl_abort_valid) ctl_abort_pulse = cycle;
    if (rst_n && u_dut.sch_pass_valid) begin
      if (u_dut.sch_pass_first) begin
        ctl_passes++;
        ctl_pass_positions = 0;
        ctl_pass_start = cycle;
      end
      ctl_pass_positions++;
    end
    if (u_taps.current_tag != ctl_front_tag) begin
      ctl_front_tag = u_taps.current_tag;
      ctl_pass_base = ctl_passes;
    end
  end
`endif

  // passes the job has started, or -1 when it is not being processed or the taps are left out
  function automatic int ctl_job_passes(input int job);
`ifndef TB_TOP_NO_TAPS
    if (ctl_front_tag == job_tag[job]) return ctl_passes - ctl_pass_base;
`endif
    return -1;
  endfunction

  function automatic bit ctl_invalid(input int job);
    return int'(status_expected[PFD_STATUS_BEATS*job][11:8]) == PFD_ST_INVALID;
  endfunction

  // The record of a job that fails before it is processed: zero CRC, pivot and iteration fields,
  // word 3 zero when the job bound nothing or its reception was stopped, and no packet.
  task automatic ctl_expect_unprocessed(input int job, input int code, input bit zero_cycles);
    int word = PFD_STATUS_BEATS * job;
    int key;
    status_expected[word] = (status_expected[word] & ~32'h0000_0f00) | 32'(code) << 8;
    status_expected[word+1] = 32'(job_users[job] & 8'hff);
    status_expected[word+2] = 32'd0;
    status_expected[word+3] = 32'd0;
    for (int index = 0; index < PFD_STATUS_BEATS; index++) status_mask[word+index] = 32'hffff_ffff;
    if (!zero_cycles) status_mask[word+3] = 32'd0;
    for (int user = 0; user < 8; user++) begin
      key = 8 * job_tag[job] + user;
      packet_start.delete(key);
      aborted_start.delete(key);
    end
    job_packets_expected[job] = 0;
    job_inject[job] = "abort";
    ctl_unprocessed[job] = 1'b1;
  endtask

  // The taps give a front transform to the next job with taps, so a job that is never processed
  // loses its own. This runs after the taps have read the jobs at time zero.
  task automatic ctl_untap_unprocessed();
`ifndef TB_TOP_NO_TAPS
    for (int job = 0; job < job_count; job++) begin
      if (ctl_unprocessed[job]) u_taps.job_taps[job] = 1'b0;
    end
`endif
  endtask

  // Words 1 and 2 of a job aborted in the given iteration. A user still iterating is decided once
  // more in it and released there, and the clamps are those of that iteration's pass.
  task automatic ctl_abort_fields(input int job, input int iteration, output logic [31:0] word1,
                                  output logic [31:0] word2);
    int key;
    int released;
    int last;
    int pivots = 0;
    logic [3:0] crc[1];
    logic [3:0] clamps[PFD_N];
    logic [7:0] crc_users = 8'd0;
    string folder = $sformatf("%s/taps/job%02x", vector_dir, job_tag[job]);
    word2 = 32'd0;
    for (int user = 0; user < 8; user++) begin
      if (job_users[job][user]) begin
        key = 8 * job_tag[job] + user;
        released = aborted_start.exists(key) ? int'(packet_words[aborted_start[key]][15:12]) : iteration;
        last = released < iteration ? released : iteration;
        crc[0] = 4'bx;
        $readmemh($sformatf("%s/iter%0d/user%0d/crc.hex", folder, last, user), crc);
        check(!$isunknown(crc[0]), $sformatf(
              "job tag %02x: no CRC result of user %0d in iteration %0d in the vectors", job_tag[job],
              user, last));
        crc_users[user] = crc[0][0];
        word2 |= 32'(last) << (4 * user);
      end
    end
    for (int position = 0; position < PFD_N; position++) clamps[position] = 4'bx;
    $readmemh($sformatf("%s/iter%0d/clamps.hex", folder, iteration), clamps);
    for (int position = 0; position < PFD_N; position++) begin
      if (!$isunknown(clamps[position])) pivots += int'(clamps[position]);
    end
    check(!$isunknown(clamps[PFD_N-1]), $sformatf(
          "job tag %02x: no clamps of iteration %0d in the vectors", job_tag[job], iteration));
    if (pivots > 65535) pivots = 65535;
    word1 = 32'(job_users[job] & 8'hff) | 32'(crc_users) << 8 | 32'(pivots) << 16;
  endtask

  task automatic ctl_expect_abort_fields(input int job, input int iteration);
    int word = PFD_STATUS_BEATS * job;
    ctl_abort_fields(job, iteration, status_expected[word+1], status_expected[word+2]);
    status_mask[word+1] = 32'hffff_ffff;
    status_mask[word+2] = 32'hffff_ffff;
    $display("%0d: job tag %02x aborted in iteration %0d: expected words 1 and 2 %h %h", cycle,
             job_tag[job], iteration, status_expected[word+1], status_expected[word+2]);
  endtask

  // the fields when the abort met a pass start too closely to tell which iteration it ended
  task automatic ctl_loose_fields(input int job);
    status_mask[PFD_STATUS_BEATS*job+1] = 32'h0000_00ff;
    status_mask[PFD_STATUS_BEATS*job+2] = 32'd0;
    $display("%0d: job tag %02x: a pass started at the abort, so its CRC, pivot and iteration fields are not compared",
             cycle, job_tag[job]);
  endtask

  // Writes ABORT. The jobs it names are marked before the write, so that a take in the cycles
  // before the response is not given to one of them, and INVALID jobs are unmarked after it,
  // because an abort leaves them alone.
  task automatic ctl_abort(input logic [8:0] value);
    for (int job = 0; job < pushes; job++) begin
      if ((value[8] || job_tag[job] == int'(value[7:0])) && abort_cycle[job] < 0 && !ctl_invalid(job)) begin
        abort_cycle[job] = cycle;
      end
    end
    write_expect(AddrAbort, 32'(value), 4'hf, RespOkay);
    ctl_abort_cycle = axil_write_answer;
    for (int job = 0; job < pushes; job++) begin
      if (ctl_invalid(job)) abort_cycle[job] = -1;
    end
    $display("%0d: ABORT %03h answered", cycle, value);
  endtask

  // an abort of a processed job in the iteration that the passes show, checked a little later
  // against a pass that started just after it
  task automatic ctl_abort_processed(input int job, input logic [8:0] value, input int iteration);
    int passes;
    ctl_abort(value);
    passes = ctl_job_passes(job);
    if (iteration > 0) ctl_expect_abort_fields(job, iteration);
    repeat (CtlDetectSlack) @(negedge clk);
    if (iteration > 0 && ctl_job_passes(job) != passes) ctl_loose_fields(job);
  endtask

  // headers of the job that became valid more than 8 cycles after the given cycle
  function automatic int ctl_started_after(input int job, input int after);
    int late = 0;
    for (int index = 0; index < ctl_valid_tag.size(); index++) begin
      if (ctl_valid_tag[index] == job_tag[job] && ctl_valid_cycle[index] - after > CtlPacketSlack) begin
        $display("job tag %02x: a packet header became valid at cycle %0d", job_tag[job],
                 ctl_valid_cycle[index]);
        late++;
      end
    end
    return late;
  endfunction

  function automatic int ctl_headers_of(input int job);
    int count = 0;
    for (int index = 0; index < ctl_valid_tag.size(); index++) begin
      if (ctl_valid_tag[index] == job_tag[job]) count++;
    end
    return count;
  endfunction

  // After the record of a job stopped while processed: no packet started after the failure, every
  // started packet completed before the record, and with a bound, the retirement no more than
  // 12,000 cycles after the failure plus the time its packet in flight took.
  task automatic ctl_check_stopped(input int job, input int failure, input bit bounded,
                                   input int passes, input string what);
    int retire;
    int flight_end = failure;
    int late = ctl_started_after(job, failure);
    check(late == 0, $sformatf(
          "job tag %02x %s: %0d packets started more than %0d cycles after the failure at cycle %0d",
          job_tag[job], what, late, CtlPacketSlack, failure));
    check(job_packets_got[job] == ctl_headers_of(job), $sformatf(
          "job tag %02x %s: %0d packet headers were valid and %0d packets completed", job_tag[job],
          what, ctl_headers_of(job), job_packets_got[job]));
    if (job_last_bits[job] >= 0) begin
      check(job_last_bits[job] < status_first_valid[job], $sformatf(
            "job tag %02x %s: record valid at cycle %0d, before the last packet word at cycle %0d",
            job_tag[job], what, status_first_valid[job], job_last_bits[job]));
      if (job_last_bits[job] > flight_end) flight_end = job_last_bits[job];
    end
    if (passes >= 0) begin
      check(ctl_job_passes(job) == passes || ctl_front_tag != job_tag[job], $sformatf(
            "job tag %02x %s: %0d passes at the record, %0d just after the failure", job_tag[job],
            what, ctl_job_passes(job), passes));
    end
`ifndef TB_TOP_NO_TAPS
    retire = job_retire_cycle[job];
`else
    retire = status_first_valid[job];
`endif
    $display(
        "MEASURE job tag %02x %s: failure at cycle %0d, %0d packets, last packet word +%0d, retirement +%0d",
        job_tag[job], what, failure, job_packets_got[job],
        job_last_bits[job] >= 0 ? job_last_bits[job] - failure : -1, retire - failure);
    if (bounded) begin
      check(retire >= failure && retire - flight_end <= CtlAbortBound, $sformatf(
            "job tag %02x %s: retired %0d cycles after the abort, %0d after its last packet word, bound %0d",
            job_tag[job], what, retire - failure, retire - flight_end, CtlAbortBound));
    end
  endtask

  task automatic ctl_wait_port_idle(input int port);
    int waited = 0;
    while ((port_beats[port].size() > 0 || in_valid[port]) && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < CtlWaitLimit, $sformatf("input %0d not idle after %0d cycles", port, waited));
  endtask

  // until the port has taken the given number of beats of the block sent last on it
  task automatic ctl_wait_beats(input int port, input int beats);
    int waited = 0;
    while (port_accepted[port] < ctl_block_base[port] + beats && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < CtlWaitLimit, $sformatf("input %0d took %0d of the %0d beats awaited",
                                           port, port_accepted[port] - ctl_block_base[port], beats));
  endtask

  // the rest of a stopped block is discarded without backpressure
  task automatic ctl_check_discard(input int job);
    int stalls[Ports];
    int waited = 0;
    repeat (CtlDetectSlack) @(negedge clk);
    for (int port = 0; port < Ports; port++) stalls[port] = port_stalls[port];
    while (!sources_idle() && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    for (int port = 0; port < Ports; port++) begin
      check(port_beats[port].size() == 0 && port_stalls[port] == stalls[port], $sformatf(
            "job tag %02x: input %0d held off the rest of the stopped block for %0d cycles, %0d beats left",
            job_tag[job], port, port_stalls[port] - stalls[port], port_beats[port].size()));
    end
  endtask

  task automatic ctl_wait_processing(input int job);
    int waited = 0;
`ifndef TB_TOP_NO_TAPS
    while (u_taps.current_tag != job_tag[job] && records_got <= job && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
`else
    while (!block_end.exists(65536 * EstPort + job_number[job]) && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    repeat (500) @(negedge clk);
`endif
    check(waited < CtlWaitLimit && records_got <= job, $sformatf(
          "job tag %02x: no front transform seen before its record", job_tag[job]));
  endtask

  // until the given position of the given pass of the job
  task automatic ctl_wait_pass(input int job, input int pass, input int positions);
    int waited = 0;
    ctl_wait_processing(job);
`ifndef TB_TOP_NO_TAPS
    while (!(ctl_job_passes(job) == pass && ctl_pass_positions >= positions) &&
           ctl_job_passes(job) <= pass && records_got <= job && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(ctl_job_passes(job) == pass && ctl_pass_positions >= positions &&
          ctl_pass_positions < PFD_N, $sformatf(
          "job tag %02x: abort meant for position %0d of pass %0d comes at position %0d of pass %0d",
          job_tag[job], positions, pass, ctl_pass_positions, ctl_job_passes(job)));
`else
    repeat (pass * 7000) @(negedge clk);
`endif
  endtask

  // IRQ_STATUS bits 0 and 6 after records, then both cleared
  task automatic ctl_record_irq(input bit failed, input string what);
    repeat (2) @(negedge clk);
    read_expect(AddrIrqStatus, failed ? 32'h41 : 32'h01, 32'h0000_0041, {"IRQ_STATUS ", what});
    check(irq === 1'b1, $sformatf("%s: irq low with IRQ_STATUS bit 0 set and enabled", what));
    write_expect(AddrIrqStatus, 32'h41, 4'hf, RespOkay);
  endtask

  task automatic ctl_start(input logic [6:0] enable);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    ctl_quiet_checks = 1'b1;
    ctl_release(16'(job_number[0] - 3), AddrCtrl, 32'd1, AddrCtrl, 32'd1);
    write_expect(AddrIrqEnable, 32'(enable), 4'hf, RespOkay);
    ctl_index_blocks();
    ctl_untap_unprocessed();
  endtask

  // one record per job, and the counters and cycle registers against the records
  task automatic ctl_records_end();
    int failed = 0;
    logic [31:0] largest = 32'd0;
    repeat (QuietCycles) @(negedge clk);
    check(records_got == job_count, $sformatf("%0d records for %0d jobs", records_got, job_count));
    for (int job = 0; job < records_got; job++) begin
      if (int'(record_words[job][0][11:8]) > PFD_ST_CRC) failed++;
      if (record_words[job][3] > largest) largest = record_words[job][3];
    end
    read_expect(AddrCntJobs, 32'(job_count), 32'hffff_ffff, "CNT_JOBS at the end");
    read_expect(AddrCntFailed, 32'(failed), 32'hffff_ffff, "CNT_FAILED at the end");
    read_expect(AddrCntRefused, 32'd0, 32'hffff_ffff, "CNT_REFUSED at the end");
    read_expect(AddrCyclesLast, record_words[job_count-1][3], 32'hffff_ffff, "CYCLES_LAST at the end");
    read_expect(AddrCyclesMax, largest, 32'hffff_ffff, "CYCLES_MAX at the end");
    read_expect(AddrStatus, 32'd0, 32'h0001_031f, "STATUS after the last record");
    read_expect(AddrPushCount, 32'(pushes), 32'hffff_ffff, "PUSH_COUNT at the end");
  endtask

  // The held PUSH of the next job and an ABORT behind it. The abort's address and data are
  // offered the given number of cycles after the push's were taken, without waiting for the push's
  // response, to bring the abort as close to the take of the job as the register port allows.
  task automatic ctl_push_abort(input logic [8:0] value, input int gap);
    int address_taken = 0;
    int data_taken = 0;
    int responses = 0;
    int waited = 0;
    int countdown = gap;
    int answer = -1;
    bit second = 1'b0;
    bit address_now;
    bit data_now;
    logic [1:0] response[2];
    if (!(register_kind[ctl_line] == LineWrite && register_address[ctl_line] == AddrPush)) begin
      $fatal(1, "regs.txt line %0d: a PUSH write expected", ctl_line + 1);
    end
    axil_acquire();
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = AddrPush;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = register_data[ctl_line];
    s_axi_wstrb   = 4'hf;
    s_axi_bready  = 1'b1;
    while (responses < 2 && waited < 1000) begin
      #(SampleDelay);
      address_now = s_axi_awvalid && s_axi_awready;
      data_now = s_axi_wvalid && s_axi_wready;
      if (s_axi_bvalid && s_axi_bready) begin
        response[responses] = s_axi_bresp;
        responses++;
        if (responses == 2) answer = cycle;
      end
      @(negedge clk);
      waited++;
      if (address_now) begin
        address_taken++;
        s_axi_awvalid = 1'b0;
      end
      if (data_now) begin
        data_taken++;
        s_axi_wvalid = 1'b0;
      end
      if (address_taken == 1 && data_taken == 1 && !second) begin
        if (countdown == 0) begin
          s_axi_awvalid = 1'b1;
          s_axi_awaddr = AddrAbort;
          s_axi_wvalid = 1'b1;
          s_axi_wdata = 32'(value);
          second = 1'b1;
        end else begin
          countdown--;
        end
      end
    end
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
    axil_busy = 1'b0;
    last_activity = cycle;
    check(responses == 2 && response[0] === RespOkay && response[1] === RespOkay, $sformatf(
          "PUSH and ABORT %03h written back to back: %0d responses, %0d and %0d", value, responses,
          response[0], response[1]));
    ctl_line++;
    pushes++;
    ctl_jobs_pushed++;
    for (int job = 0; job < pushes; job++) begin
      if ((value[8] || job_tag[job] == int'(value[7:0])) && abort_cycle[job] < 0 && !ctl_invalid(job)) begin
        abort_cycle[job] = cycle;
      end
    end
    ctl_abort_cycle = answer;
    $display("%0d: job %0d pushed and ABORT %03h offered %0d cycles after the push", cycle, pushes,
             value, gap);
  endtask

  // index of a job by its tag, for tags that one job carries
  function automatic int ctl_job(input int tag);
    if (!job_of_tag.exists(tag)) $fatal(1, "the case has no job of tag %02x", tag);
    return job_of_tag[tag];
  endfunction

  // the aborted job of a scenario: its record, its stop and the interrupt
  task automatic ctl_finish_processed(input int job, input int passes, input string what);
    int failure = ctl_abort_cycle;
    ctl_wait_record(job);
    release m_axis_bits_tready;
    ctl_check_stopped(job, failure, 1'b1, passes, what);
    ctl_record_irq(1'b1, {"after a job ", what});
  endtask

  // a clean job: pushed, its blocks sent, its record and packets as the model's
  task automatic ctl_clean_job(input int job, input string what);
    ctl_play_job();
    ctl_send_blocks(job, 1'b1, 1'b1);
    ctl_clean_record(job);
    ctl_record_irq(1'b0, {"after ", what});
  endtask

  // abort in every state a job passes through, each followed by clean jobs
  task automatic ctl_abort_test();
    int waited;
    int passes;
    int iteration;
    int job;
    int answer;
    logic [31:0] data;
    logic [31:0] word1;
    logic [31:0] word2;
    logic [1:0] response;
    int first_clean = ctl_job(8'h10);
    int second_clean = ctl_job(8'h11);
    int untaken = ctl_job(8'h12);
    int bound = ctl_job(8'h13);
    int take_sweep = ctl_job(8'h60);
    int invalid_sweep = ctl_job(8'h68);
    int take_attempt = ctl_job(8'h70);
    int saved_gaps;
    int hits = 0;
    int pushed_at;
    int take_offset[CtlTakeAttempts];
    logic [57:0] held_beat;
    int held_owner;
    int after_sweeps = ctl_job(8'h14);
    int in_antennas = ctl_job(8'h15);
    int two_antennas = ctl_job(8'h16);
    int in_estimates = ctl_job(8'h17);
    int other_slot = ctl_job(8'h44);
    int held = ctl_job(8'h18);
    int waiting = ctl_job(8'h19);
    int long_prefix = ctl_job(8'h1a);
    int last_beat = ctl_job(8'h45);
    int after_last_beat = ctl_job(8'h46);
    int front = ctl_job(8'h1b);
    int pass = ctl_job(8'h1d);
    int decoding = ctl_job(8'h1f);
    int every = ctl_job(8'h21);
    int on_time = ctl_job(8'h27);
    int shared = ctl_job(8'h28) - 1;
    int retired = ctl_job(8'h29);
    int invalid = ctl_job(8'h2a);
    int last = ctl_job(8'h2b);
    if (job_count != 61) $fatal(1, "the abort test needs a case of 61 jobs");
    for (int user = 0; user < 2; user++) begin
      if (!aborted_start.exists(8 * job_tag[decoding] + user) ||
          packet_words[aborted_start[8*job_tag[decoding]+user]][15:12] != 4'd1) begin
        $fatal(1, "the abort test needs users 0 and 1 of job tag %02x released in iteration 1",
               job_tag[decoding]);
      end
    end

    // jobs that end before they are processed
    ctl_expect_unprocessed(untaken, PFD_ST_ABORTED, 1'b1);
    ctl_expect_unprocessed(bound, PFD_ST_ABORTED, 1'b1);
    for (int index = 0; index < 6; index++) begin
      ctl_expect_unprocessed(take_sweep + index, PFD_ST_ABORTED, 1'b1);
    end
    for (int index = 0; index < 3 * CtlTakeAttempts; index++) begin
      ctl_expect_unprocessed(take_attempt + index, PFD_ST_ABORTED, 1'b1);
    end
    ctl_expect_unprocessed(in_antennas, PFD_ST_ABORTED, 1'b1);
    ctl_expect_unprocessed(in_estimates, PFD_ST_ABORTED, 1'b1);
    ctl_expect_unprocessed(waiting, PFD_ST_ABORTED, 1'b0);
    for (int index = 1; index <= 4; index++) ctl_expect_unprocessed(every + index, PFD_ST_ABORTED, 1'b1);
    ctl_expect_unprocessed(shared, PFD_ST_ABORTED, 1'b1);
    ctl_expect_unprocessed(shared + 2, PFD_ST_ABORTED, 1'b1);
    for (int index = 0; index < 4; index++) begin
      check(ctl_invalid(invalid_sweep + index), "the jobs of the INVALID sweep must be INVALID");
    end
    check(ctl_invalid(every + 5) && ctl_invalid(invalid), "jobs of the case must be INVALID");

    // the job aborted at its last input beat is either stopped in reception or processed once
    ctl_expect_processed_failure(last_beat, PFD_ST_ABORTED, 1'b0);

    ctl_start(CtlRecordIrqs);

    // not yet taken: two bound jobs wait for their blocks ahead of it
    ctl_play_job();
    ctl_play_job();
    ctl_play_job();
    repeat (SettleCycles) @(negedge clk);
    read_expect(AddrStatus, 32'd3, 32'h0000_001f, "queue with two bound jobs and one behind them");
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() == 2, $sformatf(
          "%0d jobs taken, the third must wait behind two bound jobs", taken_jobs.size()));
`endif
    ctl_abort(9'(job_tag[untaken]));
    repeat (SettleCycles) @(negedge clk);
    check(records_got == 0, "a record left before the first job's blocks were sent");
    ctl_send_blocks(first_clean, 1'b1, 1'b1);
    ctl_send_blocks(second_clean, 1'b1, 1'b1);
    ctl_clean_record(first_clean);
    ctl_clean_record(second_clean);
    ctl_wait_record(untaken);
    ctl_record_irq(1'b1, "after a job aborted before it was taken");

    // bound, and no block of it started
    ctl_play_job();
    repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() == 3, $sformatf("%0d jobs taken, the fourth must be bound",
                                            taken_jobs.size()));
`endif
    ctl_abort(9'(job_tag[bound]));
    ctl_wait_record(bound);
    ctl_record_irq(1'b1, "after a bound job aborted before its blocks");

    // Aborts right behind a push, a few cycles after the take of the job, and the same with abort
    // of every job and an INVALID job.
    for (int index = 0; index < 6; index++) begin
      job = take_sweep + index;
      if (index < 3) begin
        ctl_play_job(1'b1);
        ctl_push_abort(9'(job_tag[job]), index);
      end else begin
        ctl_play_job();
        repeat (index - 3) @(negedge clk);
        write_expect(AddrAbort, 32'(job_tag[job]), 4'hf, RespOkay);
      end
      $display("%0d: job tag %02x: abort pulse at cycle %0d, last take at cycle %0d", cycle,
               job_tag[job], ctl_abort_pulse, ctl_take_cycle);
      ctl_wait_record(job);
    end
    for (int index = 0; index < 4; index++) begin
      job = invalid_sweep + index;
      if (index < 2) begin
        ctl_play_job(1'b1);
        ctl_push_abort(9'h100, index);
      end else begin
        ctl_play_job();
        repeat (index - 2) @(negedge clk);
        ctl_abort(9'h100);
      end
      $display("%0d: INVALID job tag %02x: abort pulse at cycle %0d, last take at cycle %0d",
               cycle, job_tag[job], ctl_abort_pulse, ctl_take_cycle);
      ctl_wait_record(job);
    end
    ctl_record_irq(1'b1, "after the aborts at the take");

    // A job behind two bound jobs is taken when the first of them has its antennas. The last beat
    // of those antennas is held back and sent with no gap, and the abort of the waiting job follows
    // it by 2 to 7 cycles, so that one abort meets the take. Every job is aborted after each try.
    for (int attempt = 0; attempt < CtlTakeAttempts; attempt++) begin
      job = take_attempt + 3 * attempt;
      ctl_play_job();
      ctl_play_job();
      ctl_send_blocks(job, 1'b1, 1'b0);
      held_beat = port_beats[EstPort-1][port_beats[EstPort-1].size()-1];
      held_owner = port_owner[EstPort-1][port_owner[EstPort-1].size()-1];
      void'(port_beats[EstPort-1].pop_back());
      void'(port_owner[EstPort-1].pop_back());
      for (int port = 0; port < EstPort; port++) ctl_wait_port_idle(port);
      ctl_play_job();
      pushed_at = cycle;
      repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
      check(taken_jobs.size() > 0 && taken_jobs[taken_jobs.size()-1] == job + 1, $sformatf(
            "job tag %02x taken with two bound jobs waiting for their antennas", job_tag[job+2]));
`endif
      saved_gaps = gap_percent;
      gap_percent = 0;
      port_beats[EstPort-1].push_back(held_beat);
      port_owner[EstPort-1].push_back(held_owner);
      repeat (2 + attempt) @(negedge clk);
      write_expect(AddrAbort, 32'(job_tag[job+2]), 4'hf, RespOkay);
      gap_percent = saved_gaps;
      repeat (CtlDetectSlack) @(negedge clk);
      take_offset[attempt] = ctl_take_cycle > pushed_at ? ctl_abort_pulse - ctl_take_cycle : -1;
      $display("%0d: job tag %02x: abort pulse at cycle %0d, %s", cycle, job_tag[job+2],
               ctl_abort_pulse, take_offset[attempt] < 0 ? "not taken" : $sformatf(
               "taken %0d cycles before", take_offset[attempt]));
      ctl_abort(9'h100);
      job_last_beat[job] = -1;
      for (int index = 0; index < 3; index++) ctl_wait_record(job + index);
    end
    // with the take a fixed number of cycles after the held beat, an abort that prevents the take
    // one cycle before an abort that follows it met the cycle of the take
    for (int attempt = 0; attempt < CtlTakeAttempts; attempt++) begin
      if (take_offset[attempt] == 0 ||
          (attempt > 0 && take_offset[attempt-1] < 0 && take_offset[attempt] == 1)) begin
        hits++;
      end
    end
`ifndef TB_TOP_NO_TAPS
    check(hits > 0, "no abort met the cycle in which its job is taken");
`endif
    ctl_record_irq(1'b1, "after the aborts at a delayed take");
    ctl_clean_job(after_sweeps, "the job after the aborts at the take");

    // receiving: in mid-block on the antennas, with the estimates in
    ctl_play_job();
    ctl_send_blocks(in_antennas, 1'b0, 1'b1);
    ctl_wait_port_idle(EstPort);
    ctl_send_blocks(in_antennas, 1'b1, 1'b0);
    ctl_wait_beats(0, 500);
    ctl_abort(9'(job_tag[in_antennas]));
    job_last_beat[in_antennas] = -1;
    ctl_check_discard(in_antennas);
    ctl_wait_record(in_antennas);
    ctl_record_irq(1'b1, "after a job aborted in mid-block on the antennas");
    ctl_clean_job(two_antennas, "a clean job on two antennas");

    // Receiving: in mid-block on the estimates port, with the antennas in. The two jobs behind it
    // are bound, the second on its sample slot, which the stop must leave alone.
    ctl_play_job();
    ctl_send_blocks(in_estimates, 1'b1, 1'b0);
    for (int port = 0; port < EstPort; port++) ctl_wait_port_idle(port);
    ctl_play_job();
    ctl_play_job();
    repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() > 0 && taken_jobs[taken_jobs.size()-1] == held, $sformatf(
          "job tag %02x not taken while the estimates of job tag %02x are awaited", job_tag[held],
          job_tag[in_estimates]));
`endif
    ctl_send_blocks(in_estimates, 1'b0, 1'b1);
    ctl_wait_beats(EstPort, 10000);
    ctl_abort(9'(job_tag[in_estimates]));
    job_last_beat[in_estimates] = -1;
    ctl_check_discard(in_estimates);
    ctl_wait_record(in_estimates);
    ctl_record_irq(1'b1, "after a job aborted in mid-block on the estimates port");
    ctl_send_blocks(other_slot, 1'b1, 1'b1);
    ctl_clean_record(other_slot);
    ctl_record_irq(1'b0, "after the clean job behind the one aborted in its estimates");

    // reception ended, waiting behind a processed job whose packet m_axis_bits holds
    ctl_play_job();
    force m_axis_bits_tready = 1'b0;
    ctl_send_blocks(held, 1'b1, 1'b1);
    ctl_send_blocks(waiting, 1'b1, 1'b1);
    waited = 0;
    while (!sources_idle() && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    waited = 0;
    do begin
      axil_read(AddrStatus, data, response);
      waited++;
    end while (data[9] !== 1'b0 && waited < PollLimit);
    repeat (1000) @(negedge clk);
    axil_read(AddrStatus, data, response);
    check(data[9] === 1'b0 && data[8] === 1'b1 && data[4:0] == 5'd2 && records_got == held, $sformatf(
          "STATUS %h with %0d records: two jobs queued, one processing, none receiving expected",
          data, records_got));
    ctl_abort(9'(job_tag[waiting]));
    repeat (SettleCycles) @(negedge clk);
    check(records_got == held, "a record left while the job ahead held its packet");
    release m_axis_bits_tready;
    ctl_clean_record(held);
    ctl_wait_record(waiting);
    ctl_record_irq(1'b1, "after a job aborted while it waited for processing");
    ctl_clean_job(long_prefix, "a clean job with a prefix of 128");

    // answered within 16 cycles of the job's last input beat: stopped in reception, or processed
    // for one iteration without a packet
    ctl_play_job();
    ctl_send_blocks(last_beat, 1'b1, 1'b0);
    for (int port = 0; port < EstPort; port++) ctl_wait_port_idle(port);
    ctl_send_blocks(last_beat, 1'b0, 1'b1);
    ctl_wait_beats(EstPort, EstBeats);
    ctl_abort(9'(job_tag[last_beat]));
    answer = ctl_abort_cycle - job_last_beat[last_beat];
    check(answer <= CtlLastBeatWindow, $sformatf(
          "job tag %02x: abort answered %0d cycles after the last input beat, meant within %0d",
          job_tag[last_beat], answer, CtlLastBeatWindow));
`ifndef TB_TOP_NO_TAPS
    waited = 0;
    while (job_retire_cycle[last_beat] < 0 && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    if (job_retire_value[last_beat] == 0) begin
      job_last_beat[last_beat] = -1;
      u_taps.job_taps[last_beat] = 1'b0;
    end
`endif
    ctl_wait_record(last_beat);
    ctl_abort_fields(last_beat, 1, word1, word2);
    if (record_words[last_beat][3] == 32'd0) begin
      check(record_words[last_beat][1] == 32'(job_users[last_beat]) &&
            record_words[last_beat][2] == 32'd0, $sformatf(
            "job tag %02x stopped in reception %0d cycles after its last input beat: words 1 and 2 %h %h, expected %h 0",
            job_tag[last_beat], answer, record_words[last_beat][1], record_words[last_beat][2],
            job_users[last_beat]));
    end else begin
      check(record_words[last_beat][1] == word1 && record_words[last_beat][2] == word2, $sformatf(
            "job tag %02x processed after an abort %0d cycles after its last input beat: words 1 and 2 %h %h, expected %h %h",
            job_tag[last_beat], answer, record_words[last_beat][1], record_words[last_beat][2],
            word1, word2));
    end
    check(ctl_headers_of(last_beat) == 0, $sformatf(
          "job tag %02x sent a packet after an abort before any decision", job_tag[last_beat]));
    $display("MEASURE job tag %02x: abort answered %0d cycles after the last input beat, record %h %h %h",
             job_tag[last_beat], answer, record_words[last_beat][1], record_words[last_beat][2],
             record_words[last_beat][3]);
    ctl_record_irq(1'b1, "after a job aborted at its last input beat");
    ctl_clean_job(after_last_beat, "the job after the one aborted at its last input beat");

    // processed, before its first pass
    ctl_play_job();
    ctl_send_blocks(front, 1'b1, 1'b1);
    ctl_wait_processing(front);
    repeat (300) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(ctl_job_passes(front) == 0, $sformatf(
          "job tag %02x: %0d passes before the abort meant for its front transform", job_tag[front],
          ctl_job_passes(front)));
    iteration = 1;
`else
    iteration = 0;
`endif
    force m_axis_bits_tready = 1'b1;
    ctl_abort_processed(front, 9'(job_tag[front]), iteration);
    // the job runs the first iteration that it has not begun
    passes = ctl_job_passes(front) == 0 ? 1 : ctl_job_passes(front);
    ctl_finish_processed(front, passes, "aborted before its first pass");
    ctl_clean_job(front + 1, "the job after the one aborted before its first pass");

    // processed, at position 300 of its second frequency pass
    ctl_play_job();
    ctl_send_blocks(pass, 1'b1, 1'b1);
    ctl_wait_pass(pass, 2, 300);
    iteration = ctl_job_passes(pass);
    force m_axis_bits_tready = 1'b1;
    ctl_abort_processed(pass, 9'(job_tag[pass]), iteration);
    passes = ctl_job_passes(pass);
    ctl_finish_processed(pass, passes, "aborted in its second frequency pass");
    ctl_clean_job(pass + 1, "the job after the one aborted in a frequency pass");

    // processed, in its first decoder pass, with the packet of a released user on m_axis_bits
    ctl_play_job();
    force m_axis_bits_tready = 1'b1;
    ctl_send_blocks(decoding, 1'b1, 1'b1);
    waited = 0;
    while (ctl_headers_of(decoding) == 0 && records_got <= decoding && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(ctl_headers_of(decoding) > 0, $sformatf("job tag %02x sent no packet", job_tag[decoding]));
    iteration = ctl_job_passes(decoding);
    ctl_abort_processed(decoding, 9'(job_tag[decoding]), iteration);
    passes = ctl_job_passes(decoding);
    ctl_finish_processed(decoding, passes, "aborted in its decoder pass");
    check(job_packets_got[decoding] >= 1, $sformatf(
          "job tag %02x: the packet on m_axis_bits at the abort did not complete", job_tag[decoding]));
    ctl_clean_job(decoding + 1, "the job after the one aborted in its decoder pass");

    // every job, with one processed, one receiving, two bound, one not taken and one INVALID
    ctl_play_job();
    ctl_send_blocks(every, 1'b1, 1'b1);
    ctl_play_job();
    ctl_send_blocks(every + 1, 1'b1, 1'b1);
    for (int index = 2; index <= 5; index++) ctl_play_job();
    ctl_wait_beats(EstPort, 12000);
    if (ctl_pass_start >= 0 && cycle - ctl_pass_start < CtlPassMargin) begin
      repeat (CtlPassMargin) @(negedge clk);
    end
    iteration = ctl_job_passes(every);
`ifndef TB_TOP_NO_TAPS
    check(iteration > 0, $sformatf("job tag %02x is not in its passes at the abort of every job",
                                   job_tag[every]));
`endif
    force m_axis_bits_tready = 1'b1;
    ctl_abort_processed(every, 9'h100, iteration);
    passes = ctl_job_passes(every);
    job_last_beat[every+1] = -1;
    ctl_check_discard(every + 1);
    for (int index = 0; index <= 5; index++) ctl_wait_record(every + index);
    ctl_finish_processed(every, passes, "aborted with every job");

    // the next block: 8 users, caps of 8, on time and bit-exact
    ctl_play_job();
    ctl_send_blocks(on_time, 1'b1, 1'b1);
    ctl_clean_record(on_time);
    $display("MEASURE job tag %02x after the abort of every job: status record +%0d after the last input beat",
             job_tag[on_time], status_first_valid[on_time] - job_last_beat[on_time]);
    check(job_last_beat[on_time] >= 0 &&
          status_first_valid[on_time] - job_last_beat[on_time] <= CtlEightIterations, $sformatf(
          "job tag %02x: status record %0d cycles after the last input beat, target %0d",
          job_tag[on_time], status_first_valid[on_time] - job_last_beat[on_time], CtlEightIterations));
    ctl_record_irq(1'b0, "after the clean job with caps of 8");

    // a tag that two jobs carry: one bound, one not taken, and a bound job between them
    ctl_play_job();
    ctl_play_job();
    ctl_play_job();
    repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() > 0 && taken_jobs[taken_jobs.size()-1] == shared + 1, $sformatf(
          "the last job taken is %0d, expected the bound job between the two of tag %02x",
          taken_jobs.size() > 0 ? taken_jobs[taken_jobs.size()-1] : -1, job_tag[shared]));
`endif
    ctl_abort(9'(job_tag[shared]));
    ctl_send_blocks(shared + 1, 1'b1, 1'b1);
    ctl_wait_record(shared);
    ctl_clean_record(shared + 1);
    ctl_wait_record(shared + 2);
    ctl_record_irq(1'b1, "after two jobs of one tag were aborted");

    // an INVALID job, a tag that no job carries, and a retired job whose record is held
    ctl_play_job();
    ctl_play_job();
    ctl_abort(9'(job_tag[invalid]));
    ctl_abort(9'h0ee);
    status_limit = retired;
    ctl_send_blocks(retired, 1'b1, 1'b1);
    waited = 0;
`ifndef TB_TOP_NO_TAPS
    while (job_retire_cycle[retired] < 0 && waited < CtlWaitLimit) begin
`else
    while (!(job_packets_got[retired] == job_packets_expected[retired] && m_axis_status_tvalid) &&
           waited < CtlWaitLimit) begin
`endif
      @(negedge clk);
      waited++;
    end
    repeat (SettleCycles) @(negedge clk);
    check(m_axis_status_tvalid === 1'b1 && records_got == retired, $sformatf(
          "job tag %02x: record not held on m_axis_status after its retirement", job_tag[retired]));
    ctl_abort(9'(job_tag[retired]));
    repeat (SettleCycles) @(negedge clk);
    status_limit = -1;
    ctl_clean_record(retired);
    ctl_wait_record(invalid);
    ctl_record_irq(1'b1, "after an INVALID record");
    ctl_clean_job(last, "the last clean job");

    ctl_records_end();
  endtask

  // start beats of the next live job in the cycles after an abort of the queued jobs ahead of it
  localparam int CtlStartTimeout = 60000;

  int ctl_start_taken[Ports];

  // Offers the first beat of each chosen port's block of the job at once, so that it is valid from
  // the next rising edge, and sends with no gaps until every chosen port has taken its start beat.
  task automatic ctl_offer_start(input int job, input bit antennas, input bit estimates);
    int saved_gaps = gap_percent;
    int taken_before[Ports];
    int waited = 0;
    bit pending;
    for (int port = 0; port < Ports; port++) begin
      if ((port == EstPort) ? estimates : antennas) begin
        check(port_beats[port].size() == 0 && !in_valid[port], $sformatf(
              "job tag %02x: input %0d busy when its start beat is due", job_tag[job], port));
      end
    end
    ctl_send_blocks(job, antennas, estimates);
    gap_percent = 0;
    for (int port = 0; port < Ports; port++) begin
      taken_before[port] = port_accepted[port];
      ctl_start_taken[port] = -1;
      if ((port == EstPort) ? estimates : antennas) begin
        in_valid[port] = 1'b1;
        {in_data[port], in_user[port], in_last[port]} = port_beats[port][0];
      end
    end
    do begin
      @(negedge clk);
      waited++;
      pending = 1'b0;
      for (int port = 0; port < Ports; port++) begin
        if ((port == EstPort) ? estimates : antennas) begin
          if (ctl_start_taken[port] < 0 && port_accepted[port] > taken_before[port]) begin
            ctl_start_taken[port] = cycle;
          end
          if (ctl_start_taken[port] < 0) pending = 1'b1;
        end
      end
    end while (pending && waited < CtlWaitLimit);
    gap_percent = saved_gaps;
    check(!pending, $sformatf("job tag %02x: a start beat not taken after %0d cycles", job_tag[job],
                              waited));
  endtask

  // The record of the live job and its packets. A job that lost its block ends TIMEOUT and sends
  // no packet, so the wait ends with the record.
  task automatic ctl_live_record(input int job);
    int waited = 0;
    while (records_got <= job && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(records_got > job, $sformatf("job tag %02x: no record after %0d cycles", job_tag[job],
                                       waited));
    waited = 0;
    while (job_packets_got[job] < job_packets_expected[job] && waited < QuietCycles) begin
      @(negedge clk);
      waited++;
    end
    check(job_packets_got[job] == job_packets_expected[job], $sformatf(
          "job tag %02x: %0d of %0d packets", job_tag[job], job_packets_got[job],
          job_packets_expected[job]));
  endtask

  // after the live job's record: it was the last job taken, and after the answer
  task automatic ctl_start_report(input int job, input int answer, input bit antennas,
                                  input bit estimates, input string what);
    string taken = "";
    for (int port = 0; port < Ports; port++) begin
      if ((port == EstPort) ? estimates : antennas) begin
        taken = {taken, $sformatf(" %0d:+%0d", port, ctl_start_taken[port] - answer)};
      end
    end
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() > 0 && taken_jobs[taken_jobs.size()-1] == job && ctl_take_cycle > answer,
          $sformatf("%s: job tag %02x not taken after the abort (last take at cycle %0d)", what,
                    job_tag[job], ctl_take_cycle));
    $display("MEASURE %s: abort answered at cycle %0d, job tag %02x taken at +%0d, start beats taken at%s",
             what, answer, job_tag[job], ctl_take_cycle - answer, taken);
`else
    $display("MEASURE %s: abort answered at cycle %0d, start beats taken at%s", what, answer, taken);
`endif
  endtask

  // Two bound jobs that wait for their blocks and the queued jobs behind them share one tag, and
  // one ABORT of that tag retires them all. The next job's start beats on the chosen ports are
  // offered from the cycle after the answer, and the other ports' blocks follow.
  task automatic ctl_abort_queue_start(input int first, input int live, input bit antennas,
                                       input string what);
    int answer;
    int taken_before = taken_jobs.size();
    for (int job = first; job <= live; job++) ctl_play_job();
    repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() == taken_before + 2, $sformatf(
          "%s: %0d jobs taken of %0d pushed, two bound jobs expected", what,
          taken_jobs.size() - taken_before, live - first + 1));
`endif
    read_expect(AddrStatus, 32'(live - first + 1), 32'h0000_001f, {what, ": jobs before the abort"});
    ctl_abort(9'(job_tag[first]));
    answer = ctl_abort_cycle;
    ctl_offer_start(live, antennas, !antennas);
    ctl_send_blocks(live, !antennas, antennas);
    for (int job = first; job < live; job++) ctl_wait_record(job);
    ctl_live_record(live);
    ctl_start_report(live, answer, antennas, !antennas, what);
    ctl_record_irq(1'b1, {"after ", what});
  endtask

  // Abort of every job, with two bound and the rest queued, then the PUSH of the next job and its
  // start beats on every port from the cycle after the PUSH is answered.
  task automatic ctl_abort_all_push_start(input int first, input int live, input string what);
    int answer;
    int taken_before = taken_jobs.size();
    for (int job = first; job < live; job++) ctl_play_job();
    ctl_play_job(1'b1);
    repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(taken_jobs.size() == taken_before + 2, $sformatf(
          "%s: %0d jobs taken of %0d pushed, two bound jobs expected", what,
          taken_jobs.size() - taken_before, live - first));
`endif
    read_expect(AddrStatus, 32'(live - first), 32'h0000_001f, {what, ": jobs before the abort"});
    ctl_abort(9'h100);
    answer = ctl_abort_cycle;
    if (!(register_kind[ctl_line] == LineWrite && register_address[ctl_line] == AddrPush)) begin
      $fatal(1, "regs.txt line %0d: a PUSH write expected", ctl_line + 1);
    end
    write_expect(AddrPush, register_data[ctl_line], 4'hf, RespOkay);
    ctl_line++;
    pushes++;
    ctl_jobs_pushed++;
    $display("%0d: job %0d pushed %0d cycles after the abort of every job", cycle, pushes,
             cycle - answer);
    ctl_offer_start(live, 1'b1, 1'b1);
    for (int job = first; job < live; job++) ctl_wait_record(job);
    ctl_live_record(live);
    ctl_start_report(live, answer, 1'b1, 1'b1, what);
    ctl_record_irq(1'b1, {"after ", what});
  endtask

  task automatic ctl_abort_start_test();
    int tag_antennas = 0;
    int tag_estimates = 6;
    int every = 13;
    int last = 23;
    if (job_count != 24) $fatal(1, "the start beat test needs a case of 24 jobs");
    for (int job = 0; job < job_count; job++) begin
      if (job != tag_estimates - 1 && job != every - 1 && job != last) begin
        ctl_expect_unprocessed(job, PFD_ST_ABORTED, 1'b1);
      end
    end

    // a job that loses its block ends TIMEOUT rather than waiting for it forever
    ctl_start(CtlRecordIrqs);
    write_expect(AddrTimeout, 32'(CtlStartTimeout), 4'hf, RespOkay);
    ctl_abort_queue_start(tag_antennas, tag_estimates - 1, 1'b1,
                          "three queued jobs aborted by tag, start beats on the antennas");
    ctl_abort_queue_start(tag_estimates, every - 1, 1'b0,
                          "four queued jobs aborted by tag, start beat on the estimates port");
    ctl_abort_all_push_start(every, last, "eight queued jobs aborted with every job, then a push");
    ctl_records_end();
  endtask

  // STATUS during a parity rebuild, jobs that wait for it, and table writes meeting it
  localparam int CtlStatusBuild = 16;
  localparam int CtlStatusRebuild = 17;
  localparam int CtlStatusBank = 20;
  localparam int CtlBitBuild = 4356;
  localparam int CtlBuildSlack = 32;
  localparam int CtlReadSlack = 8;
  localparam int CtlRebuildWait = 4000;
  localparam int CtlSpareBank = 10;
  localparam int CtlOtherBank = 13;
  localparam int CtlBitEntries = 2048;

  int ctl_rebuild_first = -1;
  int ctl_rebuild_last = -1;
  int ctl_rebuild_cleared = -1;
  bit ctl_rebuild_overlap = 1'b0;

  // the job watched while it waits: its last metric beat and its first decoder step
  int ctl_watch_tag = -1;
  int ctl_watch_metrics = -1;
  int ctl_watch_step = -1;

`ifndef TB_TOP_NO_TAPS
  always @(posedge clk) begin
    if (rst_n && ctl_watch_tag >= 0 && u_taps.current_tag == ctl_watch_tag) begin
      if (u_dut.map_llr_valid && u_dut.map_llr_last && ctl_watch_metrics < 0) begin
        ctl_watch_metrics = cycle;
      end
      if (|u_dut.ilv_dec_valid && ctl_watch_step < 0) ctl_watch_step = cycle;
    end
  end
`endif

  function automatic int ctl_spare_entry(input int position);
    return (position * 1237 + 101) % CtlBitEntries;
  endfunction

  task automatic ctl_status(output logic [31:0] data);
    logic [1:0] response;
    axil_read(AddrStatus, data, response);
    check(response === RespOkay, $sformatf("STATUS read: response %0d", response));
  endtask

  // until the flipped read has happened
  task automatic ctl_wait_flip(input int job);
    int waited = 0;
    while (ctl_flip_cycle < 0 && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(ctl_flip_cycle >= 0, $sformatf("job tag %02x: no damaged read after %0d cycles",
                                         job_tag[job], waited));
  endtask

  // STATUS polled from the damaged read until it shows the rebuild of the bank
  task automatic ctl_rebuild_seen(input int bank, input string what);
    logic [31:0] data;
    int start = cycle;
    ctl_rebuild_first = -1;
    ctl_rebuild_last = -1;
    ctl_rebuild_cleared = -1;
    ctl_rebuild_overlap = 1'b0;
    do ctl_status(data); while (data[CtlStatusRebuild] !== 1'b1 && cycle - start < CtlRebuildWait);
    check(data[CtlStatusRebuild] === 1'b1, $sformatf(
          "%s: STATUS %h, REBUILD not set within %0d cycles of the damaged read of bank %0d", what, data,
          cycle - start, bank));
    if (data[CtlStatusRebuild] === 1'b1) begin
      ctl_rebuild_first = cycle;
      ctl_rebuild_last = cycle;
      check(int'(data[CtlStatusBank+:4]) == bank, $sformatf(
            "%s: STATUS %h during the rebuild, BUILD_BANK %0d, expected %0d", what, data,
            data[CtlStatusBank+:4], bank));
      $display("%0d: %s: STATUS %h shows the rebuild of bank %0d, %0d cycles after the damaged read",
               cycle, what, data, bank, cycle - ctl_flip_cycle);
    end
  endtask

  // STATUS polled until REBUILD clears; notes a read during the rebuild while the given job is in
  // its front transform or later
  task automatic ctl_rebuild_wait_end(input int bank, input int tag, input string what,
                                      output logic [31:0] after);
    logic [31:0] data;
    int start = cycle;
    do begin
      ctl_status(data);
      if (data[CtlStatusRebuild] === 1'b1) begin
        ctl_rebuild_last = cycle;
        check(int'(data[CtlStatusBank+:4]) == bank, $sformatf(
              "%s: STATUS %h during the rebuild, BUILD_BANK %0d, expected %0d", what, data,
              data[CtlStatusBank+:4], bank));
`ifndef TB_TOP_NO_TAPS
        if (tag >= 0 && u_taps.current_tag == tag) ctl_rebuild_overlap = 1'b1;
`endif
      end
    end while (data[CtlStatusRebuild] !== 1'b0 && cycle - start < 2 * CtlBitBuild);
    check(data[CtlStatusRebuild] === 1'b0, $sformatf(
          "%s: STATUS %h, REBUILD still set %0d cycles after it was seen", what, data, cycle - start));
    ctl_rebuild_cleared = cycle;
    after = data;
    if (ctl_rebuild_first >= 0) begin
      $display("MEASURE %s: rebuild of bank %0d seen from cycle %0d to %0d, clear at %0d (%0d cycles after the damaged read)",
               what, bank, ctl_rebuild_first, ctl_rebuild_last, ctl_rebuild_cleared,
               ctl_rebuild_cleared - ctl_flip_cycle);
    end
  endtask

  // IRQ_STATUS bits 0 to 5 against the expected value, then all cleared
  task automatic ctl_table_irq(input logic [31:0] expected, input string what);
    repeat (2) @(negedge clk);
    read_expect(AddrIrqStatus, expected, 32'h0000_002f, {"IRQ_STATUS ", what});
    write_expect(AddrIrqStatus, 32'h0000_007f, 4'hf, RespOkay);
  endtask

  // The estimates of both jobs, then the antennas of both, so that the second job's reception
  // ends soon after the first job's and it is processed as soon as the first retires.
  task automatic ctl_send_ahead(input int first, input int second);
    ctl_send_blocks(first, 1'b0, 1'b1);
    ctl_send_blocks(second, 1'b0, 1'b1);
    ctl_wait_port_idle(EstPort);
    ctl_send_blocks(first, 1'b1, 1'b0);
    ctl_send_blocks(second, 1'b1, 1'b0);
  endtask

  // A damaged inverse direction of bank 9 while the job behind names the bank, so its decoder
  // pass waits for the rebuild. A PERM_CTRL to the bank is refused, and a commit of another bank
  // that arrives during the rebuild is built after it.
  task automatic ctl_rebuild_waiting_job(input int damaged, input int waiting, input int bank);
    logic [31:0] data;
    logic [31:0] after;
    int first_header = ctl_header_tag.size();
    int build_start;
    string what = "rebuild with a job waiting";
    ctl_play_job();
    ctl_play_job();
    ctl_expect_parity(damaged);

    // every entry of the spare bank but the last
    write_expect(AddrPermCtrl, 32'(CtlSpareBank), 4'hf, RespOkay);
    for (int position = 0; position < CtlBitEntries - 1; position++) begin
      write_expect(AddrPermData, 32'(ctl_spare_entry(position)), 4'hf, RespOkay);
    end

    ctl_watch_tag = job_tag[waiting];
    ctl_watch_metrics = -1;
    ctl_watch_step = -1;
    ctl_rebuild_arm(damaged, bank, 41, 1'b1);
    ctl_send_ahead(damaged, waiting);
    ctl_wait_flip(damaged);
    ctl_rebuild_seen(bank, what);

    // writes during the rebuild
    write_expect(AddrPermCtrl, 32'(bank), 4'hf, RespSlvErr);
    ctl_status(data);
    check(data[CtlStatusRebuild] === 1'b1 && int'(data[CtlStatusBank+:4]) == bank, $sformatf(
          "%s: STATUS %h after a refused PERM_CTRL to bank %0d, its rebuild must go on", what, data,
          bank));
    if (data[CtlStatusRebuild] === 1'b1) ctl_rebuild_last = cycle;
    write_expect(AddrPermData, 32'(ctl_spare_entry(CtlBitEntries - 1)), 4'hf, RespOkay);
    write_expect(AddrPermCommit, 32'd1, 4'hf, RespOkay);
    write_expect(AddrPermData, 32'd0, 4'hf, RespSlvErr);
    ctl_status(data);
    check(data[CtlStatusRebuild] === 1'b1 && int'(data[CtlStatusBank+:4]) == bank, $sformatf(
          "%s: STATUS %h with a commit of bank %0d pending, the rebuild of bank %0d must show",
          what, data, CtlSpareBank, bank));
    if (data[CtlStatusRebuild] === 1'b1) ctl_rebuild_last = cycle;

    // the commit builds once the rebuild has ended
    ctl_rebuild_wait_end(bank, -1, what, after);
    check(after[CtlStatusBuild] === 1'b1 && int'(after[CtlStatusBank+:4]) == CtlSpareBank, $sformatf(
          "%s: STATUS %h when the rebuild has ended, the build of bank %0d expected", what, after,
          CtlSpareBank));
    build_start = cycle;
    do ctl_status(data); while (data[CtlStatusBuild] !== 1'b0 && cycle - build_start < 2 * CtlBitBuild);
    check(data[CtlStatusBuild] === 1'b0 && data[CtlStatusRebuild] === 1'b0, $sformatf(
          "%s: STATUS %h %0d cycles after the commit's build was seen", what, data,
          cycle - build_start));
    $display("MEASURE %s: the pending commit's build shown for %0d cycles after the rebuild", what,
             cycle - ctl_rebuild_cleared);
    check(cycle - ctl_rebuild_cleared >= CtlBitBuild - CtlBuildSlack &&
          cycle - ctl_rebuild_cleared <= CtlBitBuild + CtlBuildSlack, $sformatf(
          "%s: the build of bank %0d shown for %0d cycles, a build takes %0d", what, CtlSpareBank,
          cycle - ctl_rebuild_cleared, CtlBitBuild));
    read_expect(AddrPermValid, 32'(1 << bank | 1 << CtlSpareBank), 32'(1 << bank | 1 << CtlSpareBank) |
                32'(1 << bank | 1 << CtlSpareBank) << 16, {what, ": PERM_VALID after the build"});

    // both jobs' records; the waiting job had its metrics before the rebuild ended and decoded
    // only after it
    ctl_wait_record(damaged);
    ctl_rebuild_flip_check(damaged, bank, 1'b1, first_header);
    ctl_clean_record(waiting);
    ctl_table_irq(32'h0000_000d, {"after ", what});
    $display("MEASURE %s: job tag %02x last metric beat at cycle %0d, first decoder step +%0d, rebuild last seen at %0d",
             what, job_tag[waiting], ctl_watch_metrics, ctl_watch_step - ctl_watch_metrics,
             ctl_rebuild_last);
`ifndef TB_TOP_NO_TAPS
    if (ctl_rebuild_last >= 0) begin
      check(ctl_watch_metrics >= 0 && ctl_watch_metrics < ctl_rebuild_last - CtlReadSlack,
            $sformatf("%s: job tag %02x had its metrics at cycle %0d, not during the rebuild seen until %0d",
                      what, job_tag[waiting], ctl_watch_metrics, ctl_rebuild_last));
      check(ctl_watch_step > ctl_rebuild_last - CtlReadSlack, $sformatf(
            "%s: job tag %02x took a decoder step at cycle %0d, before the rebuild of bank %0d ended (seen at %0d)",
            what, job_tag[waiting], ctl_watch_step, bank, ctl_rebuild_last));
    end
`endif
    ctl_watch_tag = -1;
  endtask

  // a PERM_CTRL to another bank leaves the rebuild running, and one to the bank under rebuild,
  // once no job names it, stops it
  task automatic ctl_rebuild_stopped(input int damaged, input int bank);
    logic [31:0] data;
    int first_header = ctl_header_tag.size();
    string what = "rebuild stopped by PERM_CTRL";
    ctl_play_job();
    ctl_expect_parity(damaged);
    ctl_rebuild_arm(damaged, bank, 41, 1'b1);
    ctl_rebuild_send(damaged);
    ctl_wait_flip(damaged);
    ctl_rebuild_seen(bank, what);
    ctl_wait_record(damaged);
    ctl_rebuild_flip_check(damaged, bank, 1'b1, first_header);
    ctl_status(data);
    check(data[CtlStatusRebuild] === 1'b1 && int'(data[CtlStatusBank+:4]) == bank && data[4:0] == 5'd0,
          $sformatf("%s: STATUS %h after the record, the rebuild of bank %0d with no job expected", what,
                    data, bank));
    write_expect(AddrPermCtrl, 32'(CtlOtherBank), 4'hf, RespOkay);
    ctl_status(data);
    check(data[CtlStatusRebuild] === 1'b1 && int'(data[CtlStatusBank+:4]) == bank, $sformatf(
          "%s: STATUS %h after a PERM_CTRL to bank %0d, the rebuild of bank %0d must go on", what,
          data, CtlOtherBank, bank));
    write_expect(AddrPermCtrl, 32'(bank), 4'hf, RespOkay);
    repeat (2) @(negedge clk);
    read_expect(AddrStatus, 32'd0, 32'd1 << CtlStatusBuild | 32'd1 << CtlStatusRebuild,
                {what, ": STATUS after the write"});
    read_expect(AddrPermValid, 32'd0, 32'd1 << bank, {what, ": PERM_VALID after the write"});
    read_expect(AddrPermCtrl, 32'(bank), 32'h0000_001f, {what, ": PERM_CTRL after the write"});
    repeat (CtlBitBuild) @(negedge clk);
    read_expect(AddrPermValid, 32'd0, 32'd1 << bank, {what, ": PERM_VALID a build time later"});
    ctl_table_irq(32'h0000_0009, {"after ", what});
  endtask

  // A rebuild while an 8-user job on other banks is processed. Its antenna blocks follow the
  // damaged read, so that its count from the last input beat does not include the damaged job's
  // processing.
  task automatic ctl_rebuild_beside(input int damaged, input int running, input int bank);
    logic [31:0] after;
    int first_header = ctl_header_tag.size();
    int target;
    string what = "rebuild beside an 8-user job";
    ctl_play_job();
    ctl_play_job();
    ctl_expect_parity(damaged);
    ctl_rebuild_arm(damaged, bank, 41, 1'b1);
    ctl_send_blocks(damaged, 1'b0, 1'b1);
    ctl_send_blocks(running, 1'b0, 1'b1);
    ctl_wait_port_idle(EstPort);
    ctl_send_blocks(damaged, 1'b1, 1'b0);
    ctl_wait_flip(damaged);
    ctl_send_blocks(running, 1'b1, 1'b0);
    ctl_rebuild_seen(bank, what);
    ctl_rebuild_wait_end(bank, job_tag[running], what, after);
`ifndef TB_TOP_NO_TAPS
    if (ctl_rebuild_last >= 0) begin
      check(ctl_rebuild_overlap, $sformatf(
            "%s: no STATUS read showed the rebuild while job tag %02x was processed", what,
            job_tag[running]));
    end
`endif
    ctl_wait_record(damaged);
    ctl_rebuild_flip_check(damaged, bank, 1'b1, first_header);
    ctl_clean_record(running);
    target = status_first_valid[running] - job_last_beat[running];
    $display("MEASURE %s: job tag %02x status record +%0d after its last input beat", what,
             job_tag[running], target);
    check(job_last_beat[running] >= 0 && target <= CtlEightIterations, $sformatf(
          "%s: job tag %02x status record %0d cycles after its last input beat, target %0d", what,
          job_tag[running], target, CtlEightIterations));
    ctl_table_irq(32'h0000_0009, {"after ", what});
  endtask

  task automatic ctl_perm_rebuild_wait_test();
    string name;
    if (job_count != 6) $fatal(1, "the rebuild wait test needs a case of six jobs");
    ctl_start(7'h00);
    ctl_rebuild_waiting_job(0, 1, 9);
    ctl_rebuild_stopped(2, 11);
    ctl_rebuild_beside(3, 4, 12);

    // the rebuilt bank serves the next job
    ctl_play_job();
    ctl_rebuild_send(5);
    ctl_clean_record(5);
    ctl_table_irq(32'h0000_0001, "after the job on the rebuilt bank");
    ctl_records_end();

    // the damaged jobs' streams differ from the model's, so the taps are not counted
`ifndef TB_TOP_NO_TAPS
    $display("tap errors, not counted: %0d", u_taps.errors);
`endif
    name = {ctl_test, " ", case_name};
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_top %s: %0d checks, %0d records", name, checks, records_got);
      $finish;
    end else begin
      $display("TEST FAILED tb_top %s: %0d errors of %0d checks", name, errors, checks);
      $fatal(1, "tb_top %s failed", name);
    end
    #10;
  endtask

  // commit interlock: bank 6 is rebuilt, bank 7 committed again behind the rebuild, bank 8
  // loaded afresh
  localparam int CtlDamagedBank = 6;
  localparam int CtlCommittedBank = 7;
  localparam int CtlFreshBank = 8;
  localparam logic [31:0] CtlInterlockBanks = 32'h0000_01c0;

  // STATUS bits 16 and 17 and the bank field
  task automatic ctl_build_status(input bit pending, input bit rebuild, input int bank,
                                  input string what);
    logic [31:0] data;
    ctl_status(data);
    check(data[CtlStatusBuild] === pending && data[CtlStatusRebuild] === rebuild &&
          int'(data[CtlStatusBank+:4]) == bank, $sformatf(
          "%s: STATUS %h, expected commit pending %b, rebuild %b, bank %0d", what, data, pending,
          rebuild, bank));
  endtask

  // PERM_VALID of banks 6 to 8, all bit tables
  task automatic ctl_interlock_valid(input logic [31:0] valid, input string what);
    read_expect(AddrPermValid, valid, CtlInterlockBanks | CtlInterlockBanks << 16,
                {what, ": PERM_VALID"});
  endtask

  // Jobs on bank 7 pushed before a commit of it, while the commit waits for a rebuild of bank 6,
  // and while it builds, then a job on bank 8 pushed while a fresh table of it builds. A job
  // pushed after a commit reaches its decoder pass only after its estimates block, long after the
  // build has ended, so the jobs check validation, status, order and bits rather than the wait.
  task automatic ctl_perm_commit_interlock_test();
    logic [31:0] after;
    logic [31:0] data;
    int first_header;
    int waited;
    int rebuild_end;
    int commit_answer;
    int early = 0;
    int damaged = 1;
    int pending = 2;
    int building = 3;
    int fresh = 4;
    int last = 5;
    string what = "commit behind a rebuild";
    string name;
    if (job_count != 6) $fatal(1, "the commit interlock test needs a case of six jobs");
    ctl_expect_invalid(fresh);
    ctl_unprocessed[fresh] = 1'b1;
    ctl_start(7'h00);

    // bank 7 is the bank of PERM_CTRL from here on; a commit is refused while user 1 of the
    // first job decodes on it
    ctl_play_job();
    ctl_interlock_valid(32'h0000_00c0, "after the first push");
    ctl_send_blocks(early, 1'b1, 1'b1);
`ifdef TB_TOP_NO_TAPS
    $fatal(1, "the commit interlock test watches a decoder lane inside pfd_top");
`else
    waited = 0;
    while (u_dut.ilv_dec_valid[1] !== 1'b1 && records_got <= early && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(u_dut.ilv_dec_valid[1] === 1'b1, $sformatf(
          "job tag %02x: no decoder step of user 1 seen", job_tag[early]));
`endif
    write_expect(AddrPermCommit, 32'd1, 4'hf, RespSlvErr);
    ctl_build_status(1'b0, 1'b0, 0, "PERM_COMMIT while a job decodes on the bank");
    ctl_table_irq(32'h0000_0004, "after the refused PERM_COMMIT");
    ctl_clean_record(early);
    ctl_table_irq(32'h0000_0001, "after the first record");

    // a damaged read of bank 6 starts its rebuild, and bank 7 is committed behind it
    first_header = ctl_header_tag.size();
    ctl_play_job();
    ctl_expect_parity(damaged);
    ctl_rebuild_arm(damaged, CtlDamagedBank, 41, 1'b1);
    ctl_send_blocks(damaged, 1'b1, 1'b1);
    ctl_wait_flip(damaged);
    ctl_rebuild_seen(CtlDamagedBank, what);
    write_expect(AddrPermCommit, 32'd1, 4'hf, RespOkay);
    commit_answer = cycle;
    ctl_build_status(1'b1, 1'b1, CtlDamagedBank, {what, ": after the commit"});
    ctl_interlock_valid(32'h0000_00c0, {what, ": with the commit pending"});

    // a job on bank 7 pushed while its commit waits
    ctl_play_job();
    ctl_status(data);
    check(data[CtlStatusBuild] === 1'b1, $sformatf(
          "%s: STATUS %h after the push of job tag %02x, the commit of bank %0d must still be pending",
          what, data, job_tag[pending], CtlCommittedBank));
    if (data[CtlStatusRebuild] === 1'b1) ctl_rebuild_last = cycle;
    ctl_send_blocks(pending, 1'b1, 1'b1);

    // the build of bank 7 follows the rebuild, and a job on the bank is pushed during it
    ctl_rebuild_wait_end(CtlDamagedBank, -1, what, after);
    rebuild_end = ctl_rebuild_cleared;
    check(after[CtlStatusBuild] === 1'b1 && int'(after[CtlStatusBank+:4]) == CtlCommittedBank,
          $sformatf("%s: STATUS %h when the rebuild has ended, the build of bank %0d expected", what,
                    after, CtlCommittedBank));
    ctl_play_job();
    ctl_build_status(1'b1, 1'b0, CtlCommittedBank, $sformatf(
                     "%s: after the push of job tag %02x", what, job_tag[building]));
    ctl_send_blocks(building, 1'b1, 1'b1);
    do ctl_status(data); while (data[CtlStatusBuild] !== 1'b0 && cycle - rebuild_end < 2 * CtlBitBuild);
    $display("MEASURE %s: commit answered at cycle %0d, rebuild of bank %0d seen clear at %0d, build of bank %0d shown for %0d cycles after it",
             what, commit_answer, CtlDamagedBank, rebuild_end, CtlCommittedBank,
             cycle - rebuild_end);
    check(data[CtlStatusBuild] === 1'b0 && cycle - rebuild_end >= CtlBitBuild - CtlBuildSlack &&
          cycle - rebuild_end <= CtlBitBuild + CtlBuildSlack, $sformatf(
          "%s: the build of bank %0d shown for %0d cycles after the rebuild, a build takes %0d", what,
          CtlCommittedBank, cycle - rebuild_end, CtlBitBuild));
    ctl_build_status(1'b0, 1'b0, 0, {what, ": after the build"});
    ctl_interlock_valid(32'h0000_00c0, {what, ": after the build"});

    // bank 8 loaded afresh; a job pushed on it before its build ends is INVALID
    ctl_play_job();
    ctl_build_status(1'b1, 1'b0, CtlFreshBank, $sformatf(
                     "fresh commit: after the push of job tag %02x", job_tag[fresh]));
    ctl_interlock_valid(32'h0000_00c0, "fresh commit: during the build");
    waited = 0;
    do begin
      ctl_status(data);
      waited++;
    end while (data[CtlStatusBuild] !== 1'b0 && waited < PollLimit);
    ctl_interlock_valid(CtlInterlockBanks, "fresh commit: after the build");

    // both committed banks in one job
    ctl_play_job();
    ctl_send_blocks(last, 1'b1, 1'b1);

    ctl_wait_record(damaged);
    ctl_rebuild_flip_check(damaged, CtlDamagedBank, 1'b1, first_header);
    ctl_clean_record(pending);
    ctl_clean_record(building);
    ctl_wait_record(fresh);
    ctl_clean_record(last);
    ctl_table_irq(32'h0000_0009, "after the last record");
    ctl_interlock_valid(CtlInterlockBanks, "at the end");
    ctl_records_end();

    // the damaged job's streams differ from the model's, so the taps are not counted
`ifndef TB_TOP_NO_TAPS
    $display("tap errors, not counted: %0d", u_taps.errors);
`endif
    name = {ctl_test, " ", case_name};
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_top %s: %0d checks, %0d records", name, checks, records_got);
      $finish;
    end else begin
      $display("TEST FAILED tb_top %s: %0d errors of %0d checks", name, errors, checks);
      $fatal(1, "tb_top %s failed", name);
    end
    #10;
  endtask

  // The processing watchdog: a zero limit and a changed limit that must not expire with
  // m_axis_bits stalled, an expiry with m_axis_bits stalled, and a run in which nothing expires.
  task automatic ctl_watchdog_test();
    int stalled_at;
    int released_at;
    int waited;
    int quiet = ctl_job(8'h2f);
    int expiry = ctl_job(8'h30);
    logic [31:0] data;
    logic [1:0] response;
    if (job_count != 6) $fatal(1, "the watchdog test needs a case of six jobs");
    ctl_expect_processed_failure(expiry, PFD_ST_WATCHDOG, 1'b1);

    ctl_start(CtlRecordIrqs);

    // limit zero, then a limit that is changed before it is reached: no expiry
    ctl_play_job();
    force m_axis_bits_tready = 1'b0;
    ctl_send_blocks(quiet, 1'b1, 1'b1);
    waited = 0;
    while (ctl_headers_of(quiet) == 0 && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    repeat (CtlWatchdogStall / 2) @(negedge clk);
    write_expect(AddrWatchdog, 32'(CtlProcessingLimit), 4'hf, RespOkay);
    repeat (CtlProcessingLimit * 3 / 4) @(negedge clk);
    write_expect(AddrWatchdog, 32'(CtlProcessingLimit + 8), 4'hf, RespOkay);
    repeat (CtlProcessingLimit * 3 / 4) @(negedge clk);
    read_expect(AddrStatus, 32'h0000_0101, 32'h0000_031f, "STATUS with the first packet held");
    release m_axis_bits_tready;
    ctl_clean_record(quiet);
    ctl_record_irq(1'b0, "after the job whose watchdog limit was zero and then changed");
    write_expect(AddrWatchdog, 32'(CtlProcessingLimit), 4'hf, RespOkay);
    read_expect(AddrWatchdog, 32'(CtlProcessingLimit), 32'hffff_ffff, "WATCHDOG after a write");

    // both users decoded with the first packet held on m_axis_bits until long after the expiry
    ctl_play_job();
    force m_axis_bits_tready = 1'b0;
    ctl_send_blocks(expiry, 1'b1, 1'b1);
    waited = 0;
    while (ctl_headers_of(expiry) == 0 && waited < CtlWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    check(ctl_headers_of(expiry) == 1, $sformatf("job tag %02x: %0d packet headers at the stall",
                                                 job_tag[expiry], ctl_headers_of(expiry)));
    stalled_at = cycle;
    watch_start(CtlProcessingLimit);
    repeat (CtlWatchdogStall) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
    check(job_retire_cycle[expiry] < 0, $sformatf(
          "job tag %02x retired at cycle %0d with its packet in flight held", job_tag[expiry],
          job_retire_cycle[expiry]));
`endif
    check(records_got == expiry, "a record left with the packet in flight held");
    read_expect(AddrStatus, 32'h0000_0101, 32'h0000_031f, "STATUS with the packet in flight held");
    released_at = cycle;
    release m_axis_bits_tready;
    ctl_wait_record(expiry);
    check(job_packets_got[expiry] == 1 && ctl_headers_of(expiry) == 1, $sformatf(
          "job tag %02x: %0d packets started and %0d completed, only the one in flight may",
          job_tag[expiry], ctl_headers_of(expiry), job_packets_got[expiry]));
    check(job_last_bits[expiry] > released_at, $sformatf(
          "job tag %02x: its packet completed at cycle %0d, before m_axis_bits resumed at %0d",
          job_tag[expiry], job_last_bits[expiry], released_at));
    ctl_check_stopped(expiry, stalled_at, 1'b0, -1, "stalled by m_axis_bits");
    check(watch_expiry_cycle() >= stalled_at && watch_expiry_cycle() < released_at, $sformatf(
          "job tag %02x: the processing watchdog expiry was not seen between the stall at cycle %0d and the release at cycle %0d",
          job_tag[expiry], stalled_at, released_at));
    check(ctl_started_after(expiry, watch_expiry_cycle()) == 0, $sformatf(
          "job tag %02x: a packet started more than %0d cycles after the expiry at cycle %0d",
          job_tag[expiry], CtlPacketSlack, watch_expiry_cycle()));
    watch_start(0);
`ifndef TB_TOP_NO_TAPS
    check(job_retire_cycle[expiry] > job_last_bits[expiry], $sformatf(
          "job tag %02x retired at cycle %0d, before its packet in flight left at cycle %0d",
          job_tag[expiry], job_retire_cycle[expiry], job_last_bits[expiry]));
`endif
    ctl_record_irq(1'b1, "after the WATCHDOG record");
    ctl_clean_job(expiry + 1, "the job behind the WATCHDOG one");

    // both watchdogs on and nothing expiring: jobs back to back, 8 users with caps of 8 first
    write_expect(AddrTimeout, 32'(CtlInputLimit), 4'hf, RespOkay);
    read_expect(AddrTimeout, 32'(CtlInputLimit), 32'hffff_ffff, "TIMEOUT after a write");
    for (int job = expiry + 2; job < job_count; job++) begin
      ctl_play_job();
      ctl_send_blocks(job, 1'b1, 1'b1);
    end
    for (int job = expiry + 2; job < job_count; job++) ctl_clean_record(job);
    ctl_record_irq(1'b0, "after jobs under both watchdogs");
    read_expect(AddrWatchdog, 32'(CtlProcessingLimit), 32'hffff_ffff, "WATCHDOG at the end");

    ctl_records_end();
  endtask

  // INVALID jobs between two valid jobs that CTRL.enable keeps from binding a block
  localparam int CtlRunSpacing = 40;

  // the held PUSH of the next job, written no earlier than the given cycle
  task automatic ctl_push_from(input int earliest, output int answer);
    if (!(register_kind[ctl_line] == LineWrite && register_address[ctl_line] == AddrPush)) begin
      $fatal(1, "regs.txt line %0d: a PUSH write expected", ctl_line + 1);
    end
    while (cycle < earliest) @(negedge clk);
    write_expect(AddrPush, register_data[ctl_line], 4'hf, RespOkay);
    answer = axil_write_answer;
    ctl_line++;
    pushes++;
    ctl_jobs_pushed++;
    $display("%0d: job %0d (tag %02x) pushed", cycle, pushes, job_tag[pushes-1]);
  endtask

  // jobs first to last pushed CtlRunSpacing cycles apart; returns the answer of the last push
  task automatic ctl_push_run(input int first, input int last, output int answer);
    answer = -1;
    for (int job = first; job <= last; job++) begin
      ctl_play_job(1'b1);
      ctl_push_from(answer < 0 ? cycle : answer + CtlRunSpacing, answer);
    end
  endtask

  // the valid jobs at both ends of a run, which the model expects ABORTED, and INVALID between
  task automatic ctl_run_shape(input int first, input int last);
    for (int job = first; job <= last; job++) begin
      if (job == first || job == last) begin
        check(int'(status_expected[PFD_STATUS_BEATS*job][11:8]) == PFD_ST_ABORTED &&
              job_inject[job] == "abort_queued", $sformatf(
              "vectors: job tag %02x must be a valid job aborted in the queue", job_tag[job]));
      end else begin
        check(ctl_invalid(job) && job_users[job] == 0, $sformatf(
              "vectors: job tag %02x must be INVALID with no active user", job_tag[job]));
      end
    end
  endtask

  task automatic ctl_invalid_run_test();
    int answer;
    int first_end = 5;
    int second_end = 21;
    if (job_count != 22) $fatal(1, "the invalid-run test needs a case of 22 jobs");
    ctl_run_shape(0, first_end);
    ctl_run_shape(first_end + 1, second_end);

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    ctl_quiet_checks = 1'b1;
    ctl_release(16'(job_number[0] - 3), AddrCtrl, 32'd0, AddrCtrl, 32'd0);
    write_expect(AddrIrqEnable, 32'(CtlRecordIrqs), 4'hf, RespOkay);

    // A, four INVALID jobs and B, with the framers disabled, so A waits and holds every record
    ctl_push_run(0, first_end, answer);
    read_expect(AddrCtrl, 32'd0, 32'hffff_ffff, "CTRL with the first run queued");
    read_expect(AddrStatus, 32'(first_end + 1), 32'h0000_011f, "STATUS with the first run queued");
    while (cycle < answer + CtlRunSpacing) @(negedge clk);
    check(records_got == 0, $sformatf("%0d records left before the abort, while the first job waits",
                                      records_got));
    ctl_abort(9'h100);
    ctl_wait_record(first_end);
    repeat (QuietCycles) @(negedge clk);
    check(records_got == first_end + 1, $sformatf(
          "%0d records after the abort of the first run, expected %0d", records_got, first_end + 1));
    ctl_record_irq(1'b1, "after the first run");
    read_expect(AddrCntJobs, 32'(first_end + 1), 32'hffff_ffff, "CNT_JOBS after the first run");
    read_expect(AddrCntFailed, 32'(first_end + 1), 32'hffff_ffff, "CNT_FAILED after the first run");

    // the queue filled the same way, with block numbers that wrap, and one push more refused
    ctl_push_run(first_end + 1, second_end, answer);
    read_expect(AddrStatus, 32'd16, 32'h0000_011f, "STATUS with the queue full");
    write_expect(AddrPush, 32'd1, 4'hf, RespSlvErr);
    read_expect(AddrIrqStatus, 32'h02, 32'h0000_0043, "IRQ_STATUS after a push to the full queue");
    write_expect(AddrIrqStatus, 32'h02, 4'hf, RespOkay);
    read_expect(AddrPushCount, 32'(second_end + 1), 32'hffff_ffff, "PUSH_COUNT with the queue full");
    read_expect(AddrCntRefused, 32'd1, 32'hffff_ffff, "CNT_REFUSED with the queue full");
    while (cycle < answer + CtlRunSpacing) @(negedge clk);
    check(records_got == first_end + 1, $sformatf(
          "%0d records left before the second abort, while the run's first job waits", records_got));
    ctl_abort(9'h100);
    ctl_wait_record(second_end);
    repeat (QuietCycles) @(negedge clk);
    check(records_got == second_end + 1, $sformatf(
          "%0d records after the abort of the full queue, expected %0d", records_got,
          second_end + 1));
    ctl_record_irq(1'b1, "after the full queue");

    // no packet, and the counters of 22 failed records with word 3 zero
    check(ctl_valid_cycle.size() == 0 && packets_got == 0 && packet_now.size() == 0, $sformatf(
          "%0d packet headers offered on m_axis_bits, none expected", ctl_valid_cycle.size()));
    read_expect(AddrCntJobs, 32'(second_end + 1), 32'hffff_ffff, "CNT_JOBS at the end");
    read_expect(AddrCntFailed, 32'(second_end + 1), 32'hffff_ffff, "CNT_FAILED at the end");
    read_expect(AddrCntCrcFail, 32'd0, 32'hffff_ffff, "CNT_CRC_FAIL at the end");
    read_expect(AddrCntPivot, 32'd0, 32'hffff_ffff, "CNT_PIVOT at the end");
    read_expect(AddrCntRefused, 32'd1, 32'hffff_ffff, "CNT_REFUSED at the end");
    read_expect(AddrCyclesLast, 32'd0, 32'hffff_ffff, "CYCLES_LAST at the end");
    read_expect(AddrCyclesMax, 32'd0, 32'hffff_ffff, "CYCLES_MAX at the end");
    read_expect(AddrStatus, 32'd0, 32'h0001_031f, "STATUS after the last record");
    read_expect(AddrPushCount, 32'(second_end + 1), 32'hffff_ffff, "PUSH_COUNT at the end");
  endtask

  // irq at the port, sampled IrqSampleDelay after every rising edge of a window that starts at a
  // falling edge; edges are counted from 1 within the window
  localparam realtime IrqSampleDelay = 0.5ns;
  localparam int IrqLead = 3;
  localparam int IrqWindow = 12;

  logic irq_after[$];
  logic bvalid_after[$];
  int irq_changes = 0;
  bit irq_watching = 1'b0;

  // every change of irq, so that a pulse between two samples is seen as well
  always @(irq) begin
    if (irq_watching) irq_changes++;
  end

  // one cycle from a falling edge: the handshakes just before the rising edge, the outputs just
  // after it
  task automatic irq_step(output bit address_now, output bit data_now, output bit response_now,
                          output bit last_now);
    #(SampleDelay);
    address_now = s_axi_awvalid && s_axi_awready;
    data_now = s_axi_wvalid && s_axi_wready;
    response_now = s_axi_bvalid && s_axi_bready;
    last_now = m_axis_status_tvalid && m_axis_status_tready && m_axis_status_tlast;
    @(posedge clk);
    #(IrqSampleDelay);
    irq_after.push_back(irq);
    bvalid_after.push_back(s_axi_bvalid);
    @(negedge clk);
  endtask

  // lets the words of the pending record go up to its last, which is held on m_axis_status
  task automatic irq_hold_last(input string what);
    int waited = 0;
    while (!(m_axis_status_tvalid && m_axis_status_tlast) && waited < 1000) begin
      if (m_axis_status_tvalid) force m_axis_status_tready = 1'b1;
      else force m_axis_status_tready = 1'b0;
      @(negedge clk);
      waited++;
    end
    force m_axis_status_tready = 1'b0;
    check(waited < 1000, {what, ": no record with its last word on m_axis_status"});
  endtask

  // A window with a write offered after the lead-in, or none. With take_last the held last word
  // of a record is released at the falling edge after the edge at which the write's address and
  // data have both been taken, or after the lead-in without a write, so that it is taken on the
  // next edge. Returns the edge at which bvalid rose and the edge at which the last word was taken.
  task automatic irq_window(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input bit take_last, input string what, output int response_edge,
                            output int last_edge);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    bit response_done = 1'b0;
    bit address_now;
    bit data_now;
    bit response_now;
    bit last_now;
    int accept_edge = 0;
    logic [1:0] response = 2'bxx;
    string samples = "";
    response_edge = 0;
    last_edge = 0;
    check(!take_last || (m_axis_status_tvalid && m_axis_status_tlast), {
          what, ": the last word of a record must be pending"});
    irq_after.delete();
    bvalid_after.delete();
    irq_changes = 0;
    irq_watching = 1'b1;
    for (int edge_index = 1; edge_index <= IrqLead; edge_index++) begin
      irq_step(address_now, data_now, response_now, last_now);
    end
    if (write) begin
      axil_acquire();
      s_axi_awvalid = 1'b1;
      s_axi_awaddr  = address;
      s_axi_wvalid  = 1'b1;
      s_axi_wdata   = data;
      s_axi_wstrb   = 4'hf;
      s_axi_bready  = 1'b1;
    end else if (take_last) begin
      force m_axis_status_tready = 1'b1;
    end
    for (int edge_index = IrqLead + 1; edge_index <= IrqWindow; edge_index++) begin
      irq_step(address_now, data_now, response_now, last_now);
      if (address_now) begin
        address_done = 1'b1;
        s_axi_awvalid = 1'b0;
      end
      if (data_now) begin
        data_done = 1'b1;
        s_axi_wvalid = 1'b0;
      end
      if (response_now && !response_done) begin
        response_done = 1'b1;
        response = s_axi_bresp;
        s_axi_bready = 1'b0;
      end
      if (write && bvalid_after[edge_index-1] && response_edge == 0) response_edge = edge_index;
      if (last_now && last_edge == 0) begin
        last_edge = edge_index;
        force m_axis_status_tready = 1'b0;
      end
      if (write && address_done && data_done && accept_edge == 0) begin
        accept_edge = edge_index;
        if (take_last) force m_axis_status_tready = 1'b1;
      end
    end
    irq_watching = 1'b0;
    force m_axis_status_tready = 1'b0;
    if (write) begin
      s_axi_awvalid = 1'b0;
      s_axi_wvalid = 1'b0;
      s_axi_bready = 1'b0;
      axil_busy = 1'b0;
      last_activity = cycle;
      check(response_done && response === RespOkay, $sformatf(
            "%s: write %03h <= %h answered %b with %0d", what, address, data, response_done,
            response));
      check(accept_edge > 0 && response_edge == accept_edge + 1, $sformatf(
            "%s: address and data taken by edge %0d, bvalid rose at edge %0d, expected the next edge",
            what, accept_edge, response_edge));
    end
    for (int index = 0; index < irq_after.size(); index++) begin
      samples = {samples, $sformatf("%b", irq_after[index])};
    end
    $display("%0d: %s: address and data taken at edge %0d, bvalid rose at %0d, last word taken at %0d, irq after edges 1 to %0d: %s, %0d changes",
             cycle, what, accept_edge, response_edge, last_edge, irq_after.size(), samples,
             irq_changes);
  endtask

  // irq after every edge of the window: `level` up to the edge before `change_edge`, the other
  // level from it on, and no other change; no change at all when change_edge is zero
  task automatic irq_expect_change(input logic level, input int change_edge, input string what);
    logic expected;
    string wrong = "";
    for (int edge_index = 1; edge_index <= irq_after.size(); edge_index++) begin
      expected = (change_edge > 0 && edge_index >= change_edge) ? !level : level;
      if (irq_after[edge_index-1] !== expected) begin
        wrong = {wrong, $sformatf(" edge %0d: %b", edge_index, irq_after[edge_index-1])};
      end
    end
    check(change_edge <= 0 || (change_edge > IrqLead && change_edge <= irq_after.size()), $sformatf(
          "%s: the change at edge %0d lies outside the window", what, change_edge));
    check(wrong == "", $sformatf("%s: irq expected %b up to edge %0d and %b from it, differs at%s",
                                 what, level, change_edge - 1, change_edge > 0 ? !level : level,
                                 wrong));
    check(irq_changes == (change_edge > 0 ? 1 : 0), $sformatf(
          "%s: irq changed %0d times in the window", what, irq_changes));
  endtask

  // irq one cycle behind IRQ_STATUS AND IRQ_ENABLE, for writes, for a record and for both at once
  task automatic ctl_irq_timing_test();
    int response_edge;
    int last_edge;
    if (job_count != 3) $fatal(1, "the irq timing test needs a case of three jobs");
    for (int job = 0; job < job_count; job++) begin
      check(ctl_invalid(job), $sformatf("vectors: job tag %02x must be INVALID", job_tag[job]));
    end

    ctl_start(7'h00);
    force m_axis_status_tready = 1'b0;

    // bit 0 enabled and clear, then the last word of a record taken
    ctl_play_job();
    irq_hold_last("first record");
    write_expect(AddrIrqEnable, 32'h01, 4'hf, RespOkay);
    irq_window(1'b0, 12'h0, 32'd0, 1'b1, "last word taken with bit 0 enabled", response_edge,
               last_edge);
    check(last_edge == IrqLead + 1, $sformatf("the first record's last word taken at edge %0d",
                                              last_edge));
    irq_expect_change(1'b0, last_edge + 1, "last word taken with bit 0 enabled");
    read_expect(AddrIrqStatus, 32'h41, 32'h0000_007f, "IRQ_STATUS after the first record");

    // enable cleared, then set again, with bit 0 set
    irq_window(1'b1, AddrIrqEnable, 32'h00, 1'b0, "IRQ_ENABLE cleared with bit 0 set",
               response_edge, last_edge);
    irq_expect_change(1'b1, response_edge + 1, "IRQ_ENABLE cleared with bit 0 set");
    irq_window(1'b1, AddrIrqEnable, 32'h01, 1'b0, "IRQ_ENABLE set with bit 0 set", response_edge,
               last_edge);
    irq_expect_change(1'b0, response_edge + 1, "IRQ_ENABLE set with bit 0 set");

    // bit 0 cleared by a write of 1
    irq_window(1'b1, AddrIrqStatus, 32'h01, 1'b0, "IRQ_STATUS bit 0 cleared", response_edge,
               last_edge);
    irq_expect_change(1'b1, response_edge + 1, "IRQ_STATUS bit 0 cleared");
    read_expect(AddrIrqStatus, 32'h40, 32'h0000_007f, "IRQ_STATUS after bit 0 was cleared");
    read_expect(AddrIrqEnable, 32'h01, 32'hffff_ffff, "IRQ_ENABLE before the second record");

    // the enable cleared at the edge at which bit 0 is set: irq stays low
    ctl_play_job();
    irq_hold_last("second record");
    irq_window(1'b1, AddrIrqEnable, 32'h00, 1'b1, "IRQ_ENABLE cleared as the record sets bit 0",
               response_edge, last_edge);
    check(last_edge > 0 && last_edge == response_edge, $sformatf(
          "the second record's last word taken at edge %0d, the write took effect at edge %0d",
          last_edge, response_edge));
    irq_expect_change(1'b0, 0, "IRQ_ENABLE cleared as the record sets bit 0");
    read_expect(AddrIrqStatus, 32'h41, 32'h0000_007f, "IRQ_STATUS after the second record");
    read_expect(AddrIrqEnable, 32'h00, 32'hffff_ffff, "IRQ_ENABLE after the second record");
    check(irq === 1'b0, "irq high with IRQ_ENABLE clear after the second record");
    write_expect(AddrIrqStatus, 32'h7f, 4'hf, RespOkay);

    // the enable set at the edge at which bit 0 is set: high from the next edge
    ctl_play_job();
    irq_hold_last("third record");
    irq_window(1'b1, AddrIrqEnable, 32'h01, 1'b1, "IRQ_ENABLE set as the record sets bit 0",
               response_edge, last_edge);
    check(last_edge > 0 && last_edge == response_edge, $sformatf(
          "the third record's last word taken at edge %0d, the write took effect at edge %0d",
          last_edge, response_edge));
    irq_expect_change(1'b0, last_edge + 1, "IRQ_ENABLE set as the record sets bit 0");
    read_expect(AddrIrqStatus, 32'h41, 32'h0000_007f, "IRQ_STATUS after the third record");
    write_expect(AddrIrqStatus, 32'h7f, 4'hf, RespOkay);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq high after IRQ_STATUS was cleared at the end");

    release m_axis_status_tready;
    ctl_records_end();
  endtask

  task automatic ctl_main();
    string name;
    ctl_index_blocks();
    case (ctl_test)
      "reset": ctl_reset_test();
      "reset-short-pulse": ctl_short_reset_test();
      "registers": ctl_register_test();
      "parity": ctl_parity_test();
      "perm-rebuild": ctl_perm_rebuild_test();
      "abort": ctl_abort_test();
      "watchdog": ctl_watchdog_test();
      "flush-forward", "flush-decoder", "flush-inverse", "flush-gather", "flush-abort",
          "flush-push", "flush-stuck-abort":
      ctl_flush_test(ctl_test.substr(6, ctl_test.len() - 1));
`ifdef TB_TOP_NO_TAPS
      "builder-parity", "abort-rebuild-wait", "flush-parity", "flush-write", "flush-pivots",
          "chained-rebuilds", "expiry-retire", "perm-commit-damage":
      $fatal(1, "the fault tests watch and hold nets inside pfd_top, so they need the unit hierarchy");
`else
      "builder-parity": ctl_builder_parity_test();
      "abort-rebuild-wait": ctl_abort_rebuild_test();
      "flush-parity": ctl_flush_parity_test();
      "gather-abort": ctl_gather_abort_test();
      "flush-write": ctl_flush_write_test();
      "flush-pivots": ctl_flush_pivots_test();
      "chained-rebuilds": ctl_chained_rebuilds_test();
      "expiry-retire": ctl_expiry_retire_test();
      "perm-commit-damage": ctl_commit_damage_test();
`endif
      "abort-start-beats": ctl_abort_start_test();
      "perm-rebuild-wait": ctl_perm_rebuild_wait_test();
      "perm-commit-interlock": ctl_perm_commit_interlock_test();
      "invalid-run-abort": ctl_invalid_run_test();
      "irq-timing": ctl_irq_timing_test();
      default: $fatal(1, "no test %s", ctl_test);
    endcase
    check(packet_now.size() == 0, $sformatf("%0d words of an unfinished packet", packet_now.size()));

    // streams cut by a reset stay incomplete, and a flipped bit spreads into the taps
`ifndef TB_TOP_NO_TAPS
    if (ctl_test != "parity") tap_errors = u_taps.errors;
`endif
    name = {ctl_test, " ", case_name};
    if (errors == 0 && tap_errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_top %s: %0d checks, %0d records, %0d resets, %0d tap errors", name,
               checks, records_got, ctl_resets, tap_errors);
      $finish;
    end else begin
      $display("TEST FAILED tb_top %s: %0d errors of %0d checks, %0d tap errors", name, errors,
               checks, tap_errors);
      $fatal(1, "tb_top %s failed", name);
    end

    // the second simulator ends the run only at the end of the time step
    #10;
  endtask

  initial void'($value$plusargs("ctl_test=%s", ctl_test));
