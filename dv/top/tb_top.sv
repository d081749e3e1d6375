module tb_top;

  `include "pfd_defs.vh"

  localparam int Ports = 5;
  localparam int EstPort = 4;
  localparam int MaxJobs = 64;
  localparam int MaxRegisterLines = 120000;
  localparam int PollLimit = 20000;
  localparam int DrainLimit = 50000;
  localparam int QuietCycles = 300;
  localparam int StrayPrefix = 64;
  localparam int EstBeats = 1 + PFD_N * PFD_PAIRS;
  localparam int SettleCycles = 200;
  // synchronizer and local release in every unit, then the registered readies
  localparam int FirstTransferEdge = 6;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00c;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrAbort = 12'h014;
  localparam logic [11:0] AddrPush = 12'h038;
  localparam logic [11:0] AddrPushCount = 12'h03c;
  localparam logic [11:0] AddrPivotFloor = 12'h040;
  localparam logic [11:0] AddrPermCtrl = 12'h050;
  localparam logic [11:0] AddrPermCommit = 12'h058;
  localparam logic [11:0] AddrPermValid = 12'h05c;
  localparam logic [11:0] AddrTrellisAddr = 12'h060;
  localparam logic [11:0] AddrTrellisData = 12'h064;
  localparam logic [11:0] AddrUnmapped = 12'h0f0;
  localparam logic [31:0] IdValue = 32'h5046_4445;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlvErr = 2'd2;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // results
  int checks = 0;
  int errors = 0;
  string case_name = "";

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 60) $display("ERROR %0d: %s", cycle, what);
    end
  endtask

  // ports of the block
  logic s_axi_awvalid;
  wire s_axi_awready;
  logic [11:0] s_axi_awaddr;
  logic s_axi_wvalid;
  wire s_axi_wready;
  logic [31:0] s_axi_wdata;
  logic [3:0] s_axi_wstrb;
  wire s_axi_bvalid;
  logic s_axi_bready;
  wire [1:0] s_axi_bresp;
  logic s_axi_arvalid;
  wire s_axi_arready;
  logic [11:0] s_axi_araddr;
  wire s_axi_rvalid;
  logic s_axi_rready;
  wire [31:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  logic in_valid[Ports];
  wire in_ready[Ports];
  logic [31:0] in_data[Ports];
  logic [24:0] in_user[Ports];
  logic in_last[Ports];
  wire m_axis_bits_tvalid;
  logic m_axis_bits_tready;
  wire [31:0] m_axis_bits_tdata;
  wire m_axis_bits_tlast;
  wire m_axis_status_tvalid;
  logic m_axis_status_tready;
  wire [31:0] m_axis_status_tdata;
  wire m_axis_status_tlast;
  wire irq;

  pfd_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awprot        (3'd0),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arprot        (3'd0),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axis_ant0_tvalid  (in_valid[0]),
      .s_axis_ant0_tready  (in_ready[0]),
      .s_axis_ant0_tdata   (in_data[0]),
      .s_axis_ant0_tuser   (in_user[0]),
      .s_axis_ant0_tlast   (in_last[0]),
      .s_axis_ant1_tvalid  (in_valid[1]),
      .s_axis_ant1_tready  (in_ready[1]),
      .s_axis_ant1_tdata   (in_data[1]),
      .s_axis_ant1_tuser   (in_user[1]),
      .s_axis_ant1_tlast   (in_last[1]),
      .s_axis_ant2_tvalid  (in_valid[2]),
      .s_axis_ant2_tready  (in_ready[2]),
      .s_axis_ant2_tdata   (in_data[2]),
      .s_axis_ant2_tuser   (in_user[2]),
      .s_axis_ant2_tlast   (in_last[2]),
      .s_axis_ant3_tvalid  (in_valid[3]),
      .s_axis_ant3_tready  (in_ready[3]),
      .s_axis_ant3_tdata   (in_data[3]),
      .s_axis_ant3_tuser   (in_user[3]),
      .s_axis_ant3_tlast   (in_last[3]),
      .s_axis_est_tvalid   (in_valid[EstPort]),
      .s_axis_est_tready   (in_ready[EstPort]),
      .s_axis_est_tdata    (in_data[EstPort][23:0]),
      .s_axis_est_tuser    (in_user[EstPort]),
      .s_axis_est_tlast    (in_last[EstPort]),
      .m_axis_bits_tvalid  (m_axis_bits_tvalid),
      .m_axis_bits_tready  (m_axis_bits_tready),
      .m_axis_bits_tdata   (m_axis_bits_tdata),
      .m_axis_bits_tlast   (m_axis_bits_tlast),
      .m_axis_status_tvalid(m_axis_status_tvalid),
      .m_axis_status_tready(m_axis_status_tready),
      .m_axis_status_tdata (m_axis_status_tdata),
      .m_axis_status_tlast (m_axis_status_tlast),
      .irq                 (irq)
  );

`ifndef TB_TOP_NO_TAPS
  tb_top_taps #(
      .XBusWidth  (PFD_X_BUS_W),
      .YBusWidth  (PFD_Y_BUS_W),
      .Q0BusWidth (PFD_Q0_BUS_W),
      .VarBusWidth(PFD_VAR_BUS_W),
      .ShBusWidth (PFD_SH_BUS_W),
      .PairWidth  (PFD_PAIR_W)
  ) u_taps (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_fwd_start        (u_dut.sch_fwd_start),
      .sch_fwd_src          (u_dut.sch_fwd_src),
      .sch_fwd_ant          (u_dut.sch_fwd_ant),
      .sch_fwd_shift        (u_dut.sch_fwd_shift),
      .fft_fwd_valid        (u_dut.fft_fwd_valid),
      .fft_fwd_addr         (u_dut.fft_fwd_addr),
      .fft_fwd_data         (u_dut.fft_fwd_data),
      .fft_fwd_last         (u_dut.fft_fwd_last),
      .sch_pass_valid       (u_dut.sch_pass_valid),
      .sch_pass_pos         (u_dut.sch_pass_pos),
      .sch_pass_first       (u_dut.sch_pass_first),
      .sch_pass_last        (u_dut.sch_pass_last),
      .sch_pass_users       (u_dut.sch_pass_users),
      .sch_pass_ants        (u_dut.sch_pass_ants),
      .sch_pass_var         (u_dut.sch_pass_var),
      .sch_pass_fb          (u_dut.sch_pass_fb),
      .sch_pass_s           (u_dut.sch_pass_s),
      .sch_pass_sv          (u_dut.sch_pass_sv),
      .slv_out_valid        (u_dut.slv_out_valid),
      .slv_out_pos          (u_dut.slv_out_pos),
      .slv_out_x            (u_dut.slv_out_x),
      .slv_out_r            (u_dut.slv_out_r),
      .slv_out_clamps       (u_dut.slv_out_clamps),
      .slv_q0_valid         (u_dut.slv_q0_valid),
      .slv_q0               (u_dut.slv_q0),
      .ic_y_valid           (u_dut.ic_y_valid),
      .ic_y_pos             (u_dut.ic_y_pos),
      .ic_y_data            (u_dut.ic_y_data),
      .ic_sh_valid          (u_dut.ic_sh_valid),
      .ic_sh                (u_dut.ic_sh),
      .fft_inv_valid        (u_dut.fft_inv_valid),
      .fft_inv_addr         (u_dut.fft_inv_addr),
      .fft_inv_data         (u_dut.fft_inv_data),
      .fft_inv_last         (u_dut.fft_inv_last),
      .fft_inv_sat          (u_dut.fft_inv_sat),
      .ic_tz_valid          (u_dut.ic_tz_valid),
      .ic_tz_addr           (u_dut.ic_tz_addr),
      .ic_tz_user           (u_dut.ic_tz_user),
      .ic_tz_data           (u_dut.ic_tz_data),
      .ic_tz_last           (u_dut.ic_tz_last),
      .map_llr_valid        (u_dut.map_llr_valid),
      .map_llr_addr         (u_dut.map_llr_addr),
      .map_llr_user         (u_dut.map_llr_user),
      .map_llr_data         (u_dut.map_llr_data),
      .map_llr_last         (u_dut.map_llr_last),
      .ilv_dec_valid        (u_dut.ilv_dec_valid),
      .ilv_dec_ready        (u_dut.ilv_dec_ready),
      .ilv_dec_data         (u_dut.ilv_dec_data),
      .ilv_dec_first        (u_dut.ilv_dec_first),
      .ilv_dec_last         (u_dut.ilv_dec_last),
      .ilv_dec_user         (u_dut.ilv_dec_user),
      .dec_ext_valid        (u_dut.dec_ext_valid),
      .dec_ext_step         (u_dut.dec_ext_step),
      .dec_ext_data         (u_dut.dec_ext_data),
      .dec_app_data         (u_dut.dec_app_data),
      .dec_ext_user         (u_dut.dec_ext_user),
      .dec_ext_last         (u_dut.dec_ext_last),
      .dec_done_valid       (u_dut.dec_done_valid),
      .dec_done_user        (u_dut.dec_done_user),
      .dec_done_crc         (u_dut.dec_done_crc),
      .map_sv_valid         (u_dut.map_sv_valid),
      .map_sv_step          (u_dut.map_sv_step),
      .map_sv_data          (u_dut.map_sv_data),
      .map_var_valid        (u_dut.map_var_valid),
      .map_var_user         (u_dut.map_var_user),
      .map_var              (u_dut.map_var),
      .map_sv_peak          (u_dut.map_sv_peak),
      .sch_gather_start     (u_dut.sch_gather_start),
      .sch_gather_user      (u_dut.sch_gather_user),
      .ilv_gather_valid     (u_dut.ilv_gather_valid),
      .ilv_gather_addr      (u_dut.ilv_gather_addr),
      .ilv_gather_data      (u_dut.ilv_gather_data),
      .ilv_gather_last      (u_dut.ilv_gather_last),
      .sch_job_take         (u_dut.sch_job_take),
      .sch_bind_valid       (u_dut.sch_bind_valid),
      .sch_bind_slot        (u_dut.sch_bind_slot),
      .sch_bind_block       (u_dut.sch_bind_block),
      .fft_rx_done          (u_dut.fft_rx_done),
      .fft_rx_slot          (u_dut.fft_rx_slot),
      .fft_rx_code          (u_dut.fft_rx_code),
      .sch_slot_release     (u_dut.sch_slot_release),
      .sch_slot_release_slot(u_dut.sch_slot_release_slot),
      .sch_inv_valid        (u_dut.sch_inv_valid),
      .sch_inv_last         (u_dut.sch_inv_last),
      .sch_assign_valid     (u_dut.sch_assign_valid),
      .ilv_assign_ready     (u_dut.ilv_assign_ready),
      .sch_ctx_valid        (u_dut.sch_ctx_valid),
      .sch_tz_valid         (u_dut.sch_tz_valid),
      .sch_retire_valid     (u_dut.sch_retire_valid),
      .sch_retire_code      (u_dut.sch_retire_code),
      .sch_retire_cycles    (u_dut.sch_retire_cycles)
  );
`endif

  // settings
  string vector_dir;
  int seed = 1;
  int gap_percent = 10;
  int stall_percent = 20;
  int max_cycles = 600000;
  int idle_limit = 150000;
  int status_target = 0;
  int bits_target = 0;
  bit stray_block = 1'b0;
  bit register_checks = 1'b0;
  bit trace_axil = 1'b0;
  bit trace_blocks = 1'b0;
  string options;

  function automatic int unsigned next_random(input int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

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

  // jobs in push order
  int job_count = 0;
  int job_tag[MaxJobs];
  int job_number[MaxJobs];
  int job_users[MaxJobs];
  int job_antennas[MaxJobs];
  string job_inject[MaxJobs];
  int job_of_tag[int];
  int job_of_number[int];

  // expected status words
  int record_count = 0;
  logic [31:0] status_expected[$];
  logic status_last_expected[$];
  logic [31:0] status_mask[$];

  // expected packets, keyed by 8 tag + user
  logic [31:0] packet_words[$];
  int packet_start[int];
  int packet_length[int];
  bit packet_seen[int];
  int packet_count = 0;
  int aborted_start[int];
  int aborted_length[int];
  int job_packets_expected[MaxJobs];
  int job_packets_got[MaxJobs];

  // register sequence of the MAC
  localparam byte LineWrite = 8'd0;
  localparam byte LinePoll = 8'd1;
  localparam byte LineWriteResponse = 8'd2;
  localparam byte LineRead = 8'd3;
  localparam byte LineDelay = 8'd4;
  localparam byte LineSync = 8'd5;

  // events of sync lines
  localparam int EventReleaseInputs = 0;
  localparam int EventReleaseStatus = 1;
  localparam int EventIterating = 2;
  localparam int EventRunning = 3;
  localparam int EventTaken = 4;
  localparam int EventRetired = 5;
  localparam int EventRecords = 6;

  int register_lines = 0;
  byte register_kind[MaxRegisterLines];
  logic [11:0] register_address[MaxRegisterLines];
  logic [31:0] register_data[MaxRegisterLines];
  logic [31:0] register_mask[MaxRegisterLines];
  logic [11:0] final_address[$];
  logic [31:0] final_value[$];

  // beats {tdata, tuser, tlast} of each input port
  logic [57:0] port_file[Ports][$];
  logic [57:0] port_beats[Ports][$];

  // job whose block each beat belongs to, -1 for none
  int port_owner_file[Ports][$];
  int port_owner[Ports][$];

  // the job's last input beat, taken on a port it binds before its retirement and any abort
  int job_last_beat[MaxJobs];
  int abort_cycle[MaxJobs];
  int abort_answer[MaxJobs];

  // the job's sch_retire_valid pulse and sch_retire_cycles, and the jobs taken in order
  int job_retire_cycle[MaxJobs];
  int job_retire_value[MaxJobs];
  int taken_jobs[$];
  bit job_skipped[MaxJobs];
  int take_next = 0;
  int retire_next = 0;
  bit port_go[Ports];
  int unsigned port_random[Ports];
  int port_stalls[Ports];
  int port_accepted[Ports];
  logic [15:0] port_number[Ports];
  int block_end[int];
  int hold_records[int];
  int job_est_beats[MaxJobs];
  int last_activity = 0;
  bit aligned_blocks = 1'b0;
  int block_period = 0;
  bit push_after_record = 1'b0;
  bit registers_with_blocks = 1'b0;
  bit hold_inputs = 1'b0;
  bit hold_status = 1'b0;
  int status_limit = -1;
  bit antennas_after_estimates = 1'b0;
  bit registers_done = 1'b0;
  int pushes = 0;
  int records_got = 0;
  int period_origin = -1;
  int est_done_job = -1;

  task automatic load_jobs();
    string line;
    string inject;
    int fd;
    int tag;
    int number;
    int users;
    int antennas;
    int prefix;
    fd = $fopen({vector_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", vector_dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line, "%h %h %h %h %h %s", tag, number, users, antennas, prefix, inject
          ) != 6) begin
        continue;
      end
      job_tag[job_count] = tag;
      job_number[job_count] = number;
      job_users[job_count] = users;
      job_antennas[job_count] = antennas;
      job_inject[job_count] = inject;
      job_packets_expected[job_count] = 0;
      job_of_tag[tag] = job_count;
      job_of_number[number] = job_count;
      job_count++;
    end
    $fclose(fd);
    if (job_count == 0) $fatal(1, "no jobs in %s/jobs.txt", vector_dir);
  endtask

  task automatic load_status();
    string line;
    int fd;
    logic [31:0] data;
    logic [31:0] mask;
    logic last;
    fd = $fopen({vector_dir, "/status.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/status.hex", vector_dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h %h", data, last, mask) != 3) continue;
      status_expected.push_back(data);
      status_last_expected.push_back(last);
      status_mask.push_back(mask);
    end
    $fclose(fd);
    record_count = status_expected.size() / PFD_STATUS_BEATS;
    if (record_count != job_count) begin
      $fatal(1, "%0d status records expected for %0d jobs", record_count, job_count);
    end
  endtask

  // packets of one file into the store; returns the number of packets
  task automatic load_packets(input string path, input bit aborted, output int count);
    string line;
    int fd;
    int start;
    int key;
    logic [31:0] data;
    logic last;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    start = packet_words.size();
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h", data, last) != 2) continue;
      packet_words.push_back(data);
      if (last) begin
        key = 8 * int'(packet_words[start][7:0]) + int'(packet_words[start][10:8]);
        if (aborted) begin
          aborted_start[key]  = start;
          aborted_length[key] = packet_words.size() - start;
        end else begin
          packet_start[key]  = start;
          packet_length[key] = packet_words.size() - start;
          if (job_of_tag.exists(int'(packet_words[start][7:0]))) begin
            job_packets_expected[job_of_tag[int'(packet_words[start][7:0])]]++;
          end
        end
        count++;
        start = packet_words.size();
      end
    end
    $fclose(fd);
  endtask

  // a fourth field, when present, names the job that the beat counts for (-1 for none); without
  // it a beat counts for the job whose valid start beat began the block
  task automatic load_stream(input int port, input string path);
    string line;
    int fd;
    int fields;
    logic [31:0] data;
    logic [24:0] user;
    logic last;
    int number;
    int owner = -1;
    int given;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      fields = $sscanf(line, "%h %h %h %d", data, user, last, given);
      if (fields < 3) continue;
      if (user[0]) begin
        owner = -1;
        if (user[24:17] == number_check(user[16:1]) && job_of_number.exists(int'(user[16:1]))) begin
          owner = job_of_number[int'(user[16:1])];
        end
      end
      port_file[port].push_back({data, user, last});
      port_owner_file[port].push_back(fields == 4 ? given : owner);
      if (user[0]) begin
        number = int'(user[16:1]);
        check(job_of_number.exists(number) || (fields == 4 && given < 0), $sformatf(
              "vectors: port %0d carries block %0d, which no job names", port, number));
        if (job_of_number.exists(number) && job_inject[job_of_number[number]] != "bad_check" &&
            (fields < 4 || given >= 0)) begin
          check(user[24:17] == number_check(user[16:1]), $sformatf(
                "vectors: port %0d block %0d check %h, the CRC-8 of the number is %h",
                port,
                number,
                user[24:17],
                number_check(
                    user[16:1]
                )
                ));
        end
      end
    end
    $fclose(fd);
  endtask

  // start beats that wait until a number of records have left, so that a job's input watchdog
  // expires before the next block reaches the port
  task automatic load_holds();
    string line;
    int fd;
    int port;
    int number;
    int records;
    fd = $fopen({vector_dir, "/holds.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h %h", port, number, records) != 3) continue;
      hold_records[65536*port+number] = records;
    end
    $fclose(fd);
  endtask

  task automatic load_registers();
    string line;
    string kind;
    string event_name;
    int fd;
    int fields;
    logic [31:0] address;
    logic [31:0] first;
    logic [31:0] second;
    fd = $fopen({vector_dir, "/regs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/regs.txt", vector_dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      // one format per kind, because a conversion left over ends the scan as end of input
      if (line.len() < 2) continue;
      if (register_lines >= MaxRegisterLines) begin
        $fatal(1, "more than %0d register lines", MaxRegisterLines);
      end
      first  = 32'd0;
      second = 32'd0;
      case (line[0])
        "P", "E", "R": fields = $sscanf(line, "%s %h %h %h", kind, address, first, second) - 4;
        "W": fields = $sscanf(line, "%s %h %h", kind, address, first) - 3;
        "D": begin
          fields  = $sscanf(line, "%s %h", kind, first) - 2;
          address = 32'd0;
        end
        "S": begin
          fields = $sscanf(line, "%s %s %h", kind, event_name, first) - 3;
          case (event_name)
            "release_inputs": address = EventReleaseInputs;
            "release_status": address = EventReleaseStatus;
            "iterating": address = EventIterating;
            "running": address = EventRunning;
            "taken": address = EventTaken;
            "retired": address = EventRetired;
            "records": address = EventRecords;
            default: $fatal(1, "regs.txt: unknown event in %s", line);
          endcase
        end
        default: fields = -1;
      endcase
      if (fields != 0) $fatal(1, "regs.txt: cannot read the line %s", line);
      case (line[0])
        "P": register_kind[register_lines] = LinePoll;
        "E": register_kind[register_lines] = LineWriteResponse;
        "R": register_kind[register_lines] = LineRead;
        "D": register_kind[register_lines] = LineDelay;
        "S": register_kind[register_lines] = LineSync;
        default: register_kind[register_lines] = LineWrite;
      endcase
      register_address[register_lines] = address[11:0];
      register_data[register_lines] = (line[0] == "P" || line[0] == "R") ? second : first;
      register_mask[register_lines] = (line[0] == "P" || line[0] == "R") ? first : second;
      register_lines++;
    end
    $fclose(fd);
    fd = $fopen({vector_dir, "/final_reads.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/final_reads.txt", vector_dir);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h", address, first) != 2) continue;
      final_address.push_back(address[11:0]);
      final_value.push_back(first);
    end
    $fclose(fd);
  endtask

  task automatic load_vectors();
    int count;
    load_jobs();
    load_status();
    load_packets({vector_dir, "/bits.hex"}, 1'b0, packet_count);
    for (int job = 0; job < job_count; job++) begin
      if (job_inject[job] == "abort") begin
        load_packets($sformatf("%s/bits_aborted_job%02x.hex", vector_dir, job_tag[job]), 1'b1,
                     count);
      end
    end
    for (int port = 0; port < Ports; port++) begin
      load_stream(port, port == EstPort ? {vector_dir, "/est.hex"} : $sformatf(
                  "%s/ant%0d.hex", vector_dir, port));
    end
    load_holds();
    load_registers();
    $display("vectors %s: %0d jobs, %0d packets, %0d register accesses, %0d estimate beats",
             vector_dir, job_count, packet_count, register_lines, port_file[EstPort].size());
  endtask

  // radio and estimator: one source per input port, with random gaps between beats
  function automatic void beat_accepted(input int port, input logic [57:0] beat, input int owner);
    logic [24:0] user = beat[25:1];
    port_accepted[port]++;
    last_activity = cycle;
    if (owner >= 0 && owner < MaxJobs && port == EstPort) job_est_beats[owner]++;
    if (owner >= 0 && owner < MaxJobs && (port == EstPort || job_antennas[owner][port]) &&
        abort_cycle[owner] < 0 &&
        !(job_retire_cycle[owner] >= 0 && cycle > job_retire_cycle[owner])) begin
      job_last_beat[owner] = cycle;
    end
    if (trace_blocks && user[0]) begin
      $display("%0d: port %0d takes the start beat of block %0d%s", cycle, port, user[16:1],
               user[24:17] == number_check(user[16:1]) ? "" : " with a wrong check");
    end
    if (trace_blocks && beat[0]) $display("%0d: port %0d takes tlast", cycle, port);
    if (user[0] && user[24:17] == number_check(user[16:1])) port_number[port] = user[16:1];
    if (beat[0]) block_end[65536*port+int'(port_number[port])] = cycle;
    if (beat[0] && port == EstPort && job_of_number.exists(int'(port_number[port]))) begin
      est_done_job = job_of_number[int'(port_number[port])];
    end
  endfunction

  // with aligned blocks, an antenna block starts only when the previous job's estimates are in,
  // as a radio and an estimator that deliver one block per period would
  // with a block period, job j's blocks start no earlier than j periods after the first start
  // with the registers played beside the blocks, a job's blocks wait for its push
  // with antennas after estimates, a job's antenna blocks start once its estimates are in
  function automatic bit block_may_start(input int port, input logic [57:0] beat);
    int job;
    if (beat[1] && hold_inputs) return 1'b0;
    if (beat[1] && hold_records.exists(65536 * port + int'(beat[17:2])) &&
        records_got < hold_records[65536*port+int'(beat[17:2])]) begin
      return 1'b0;
    end
    if (!beat[1] || !job_of_number.exists(int'(beat[17:2]))) return 1'b1;
    job = job_of_number[int'(beat[17:2])];
    if (registers_with_blocks && job >= pushes) return 1'b0;
    if (antennas_after_estimates && port != EstPort &&
        !block_end.exists(65536 * EstPort + int'(beat[17:2]))) begin
      return 1'b0;
    end
    if (block_period > 0) begin
      if (period_origin < 0) period_origin = cycle;
      if (cycle < period_origin + job * block_period) return 1'b0;
    end
    if (!aligned_blocks || port == EstPort) return 1'b1;
    return job == 0 || est_done_job >= job - 1;
  endfunction

  for (genvar port = 0; port < Ports; port++) begin : g_source
    always @(posedge clk) begin
      if (!rst_n) begin
        in_valid[port] <= 1'b0;
      end else if (in_valid[port] && !in_ready[port]) begin
        port_stalls[port]++;
      end else begin
        if (in_valid[port]) begin
          beat_accepted(port, port_beats[port][0], port_owner[port][0]);
          void'(port_beats[port].pop_front());
          void'(port_owner[port].pop_front());
        end
        port_random[port] = next_random(port_random[port]);
        if (port_go[port] && port_beats[port].size() > 0 &&
            port_random[port] % 100 >= gap_percent && block_may_start(
                port, port_beats[port][0]
            )) begin
          in_valid[port] <= 1'b1;
          {in_data[port], in_user[port], in_last[port]} <= port_beats[port][0];
        end else begin
          in_valid[port] <= 1'b0;
          in_data[port]  <= 32'hx;
          in_user[port]  <= 25'hx;
          in_last[port]  <= 1'bx;
        end
      end
    end
  end

  function automatic bit sources_idle();
    for (int port = 0; port < Ports; port++) begin
      if (port_beats[port].size() > 0 || in_valid[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // AXI4-Lite master. Every task starts and ends at a falling edge, drives there and samples just
  // before the rising edge, so that no signal takes two assignments in one time step.
  localparam realtime SampleDelay = 1.4ns;

  bit axil_busy = 1'b0;

  // cycle of the last write response, labelled as the header and beat monitors label a handshake
  int axil_write_answer = -1;

  task automatic axil_acquire();
    while (axil_busy) @(negedge clk);
    axil_busy = 1'b1;
  endtask

  task automatic axil_write(input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [1:0] response);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    bit response_done = 1'b0;
    axil_acquire();
    s_axi_awvalid = 1'b1;
    s_axi_awaddr  = address;
    s_axi_wvalid  = 1'b1;
    s_axi_wdata   = data;
    s_axi_wstrb   = strobes;
    s_axi_bready  = 1'b1;
    while (!response_done) begin
      #(SampleDelay);
      if (s_axi_awvalid && s_axi_awready) address_done = 1'b1;
      if (s_axi_wvalid && s_axi_wready) data_done = 1'b1;
      if (s_axi_bvalid && s_axi_bready) begin
        response_done = 1'b1;
        response = s_axi_bresp;
        axil_write_answer = cycle;
      end
      @(negedge clk);
      if (address_done) s_axi_awvalid = 1'b0;
      if (data_done) s_axi_wvalid = 1'b0;
    end
    s_axi_bready = 1'b0;
    last_activity = cycle;
    axil_busy = 1'b0;
    if (address == AddrAbort && response === RespOkay) begin
      for (int job = 0; job < pushes && job < MaxJobs; job++) begin
        if (abort_cycle[job] < 0 && (data[8] || job_tag[job] == int'(data[7:0]))) begin
          abort_cycle[job] = cycle;
        end
      end
    end
    if (trace_axil)
      $display("%0d: write %03h <= %h (%b), response %0d", cycle, address, data, strobes, response);
  endtask

  task automatic axil_read(input logic [11:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    axil_acquire();
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = address;
    s_axi_rready  = 1'b1;
    while (!data_done) begin
      #(SampleDelay);
      if (s_axi_arvalid && s_axi_arready) address_done = 1'b1;
      if (s_axi_rvalid && s_axi_rready) begin
        data_done = 1'b1;
        data = s_axi_rdata;
        response = s_axi_rresp;
      end
      @(negedge clk);
      if (address_done) s_axi_arvalid = 1'b0;
    end
    s_axi_rready = 1'b0;
    last_activity = cycle;
    axil_busy = 1'b0;
    if (trace_axil) $display("%0d: read %03h = %h, response %0d", cycle, address, data, response);
  endtask

  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobes, input logic [1:0] expected);
    logic [1:0] response;
    axil_write(address, data, strobes, response);
    check(response === expected, $sformatf(
          "write %03h <= %h (strobes %b): response %0d, expected %0d",
          address,
          data,
          strobes,
          response,
          expected
          ));
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask, input string what);
    logic [31:0] data;
    logic [ 1:0] response;
    axil_read(address, data, response);
    check(response === RespOkay && ((data ^ expected) & mask) === 32'd0, $sformatf(
          "%s: read %03h gives %h (response %0d), expected %h under mask %h",
          what,
          address,
          data,
          response,
          expected,
          mask
          ));
  endtask

  // the first read is offered in the first cycle after the release of reset
  task automatic first_access();
    logic [31:0] data;
    logic [1:0] response;
    int edges = 0;
    int accepted = 0;
    bit data_done = 1'b0;
    axil_acquire();
    s_axi_arvalid = 1'b1;
    s_axi_araddr  = AddrId;
    s_axi_rready  = 1'b1;
    while (!data_done && edges < 100) begin
      #(SampleDelay);
      edges++;
      if (s_axi_arvalid && s_axi_arready) accepted = edges;
      if (s_axi_rvalid && s_axi_rready) begin
        data_done = 1'b1;
        data = s_axi_rdata;
        response = s_axi_rresp;
      end
      @(negedge clk);
      if (accepted > 0) s_axi_arvalid = 1'b0;
    end
    s_axi_rready = 1'b0;
    axil_busy = 1'b0;
    check(accepted == FirstTransferEdge, $sformatf(
          "read offered at the release of reset was accepted on rising edge %0d, expected %0d",
          accepted,
          FirstTransferEdge
          ));
    check(data_done && data === IdValue && response === RespOkay, $sformatf(
          "first read of ID gives %h, response %0d", data, response));
    $display("%0d: the read offered at the release of reset was accepted on rising edge %0d",
             cycle, accepted);
  endtask

  task automatic reset_values();
    read_expect(AddrId, IdValue, 32'hffff_ffff, "ID");
    read_expect(AddrCtrl, 32'd0, 32'hffff_ffff, "CTRL after reset");
    read_expect(AddrStatus, 32'd0, 32'hffff_ffff, "STATUS after reset");
    read_expect(AddrIrqEnable, 32'd0, 32'hffff_ffff, "IRQ_ENABLE after reset");
    read_expect(AddrPushCount, 32'd0, 32'hffff_ffff, "PUSH_COUNT after reset");
    read_expect(AddrPivotFloor, 32'd64, 32'hffff_ffff, "PIVOT_FLOOR after reset");
    read_expect(AddrPermValid, 32'd0, 32'h0000_ffff, "PERM_VALID after reset");
  endtask

  // the (5,7) table after reset: state 2 u[t-1] + u[t-2], branch u
  task automatic trellis_reset_table();
    logic [31:0] expected;
    logic [31:0] mask;
    int previous;
    int older;
    int code;
    for (int state = 0; state < PFD_STATES_MAX; state++) begin
      for (int branch = 0; branch < PFD_BRANCHES_MAX; branch++) begin
        write_expect(AddrTrellisAddr, 32'(branch << 8 | state << 4), 4'hf, RespOkay);
        if (state < 4 && branch < 2) begin
          previous = state >> 1;
          older = state & 1;
          code = (branch ^ older) + 2 * (branch ^ previous ^ older);
          expected = 32'(1 | (2 * branch + previous) << 4 | branch << 8 | code << 12);
          mask = 32'hffff_ffff;
        end else begin
          expected = 32'd0;
          mask = 32'd1;
        end
        read_expect(AddrTrellisData, expected, mask, $sformatf(
                    "QPSK trellis entry state %0d branch %0d after reset", state, branch));
      end
    end
  endtask

  // a block on every port while no job is queued, which the framers must discard
  task automatic send_unqueued_block(input logic [15:0] number);
    int stalls_before[Ports];
    int length;
    int unsigned random_state = 32'h1234_5678 ^ seed;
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
      stalls_before[port] = port_stalls[port];
      port_go[port] = 1'b1;
    end
    $display("%0d: block %0d sent on every port with no job queued", cycle, number);
    while (!sources_idle()) @(negedge clk);
    for (int port = 0; port < Ports; port++) begin
      check(port_stalls[port] == stalls_before[port], $sformatf(
            "port %0d held off a block with no job queued for %0d cycles",
            port,
            port_stalls[port] - stalls_before[port]
            ));
      port_go[port] = 1'b0;
    end
    $display("%0d: the block with no job queued has been taken on every port", cycle);
  endtask

  // MAC: the register sequence of the vectors, with table checks

  task automatic play_registers();
    logic [31:0] data;
    logic [1:0] response;
    int bank = 0;
    int kind = 0;
    bit commit_pending = 1'b0;
    int polls;
    for (int line = 0; line < register_lines; line++) begin
      case (register_kind[line])
        LineWrite: begin
          if (register_address[line] == AddrPush && pushes == 0 && stray_block) begin
            send_unqueued_block(16'(job_number[0]));
          end
          // with an empty queue at every push, a job may carry any block number
          if (register_address[line] == AddrPush && push_after_record) begin
            while (records_got < pushes) @(negedge clk);
          end
          write_expect(register_address[line], register_data[line], 4'hf, RespOkay);
          case (register_address[line])
            AddrPermCtrl: begin
              bank = int'(register_data[line][3:0]);
              kind = int'(register_data[line][4]);
              axil_read(AddrPermValid, data, response);
              check(response === RespOkay && data[bank] === 1'b0, $sformatf(
                    "PERM_VALID %h after PERM_CTRL selects bank %0d, its flag must be clear",
                    data,
                    bank
                    ));
            end
            AddrPermCommit: commit_pending = 1'b1;
            AddrPush: begin
              pushes++;
              $display("%0d: job %0d pushed", cycle, pushes);
            end
            default: ;
          endcase
        end
        LinePoll: begin
          polls = 0;
          do begin
            axil_read(register_address[line], data, response);
            polls++;
          end while (((data & register_mask[line]) !== register_data[line]) && polls < PollLimit);
          check(polls < PollLimit, $sformatf(
                "poll of %03h for %h under %h never matched (last %h)",
                register_address[line],
                register_data[line],
                register_mask[line],
                data
                ));
          if (commit_pending) begin
            axil_read(AddrPermValid, data, response);
            check(response === RespOkay && data[bank] === 1'b1 && data[16+bank] === 1'(kind),
                  $sformatf("PERM_VALID %h after the build of bank %0d (kind %0d)", data, bank, kind
                  ));
            commit_pending = 1'b0;
            $display("%0d: permutation bank %0d loaded", cycle, bank);
          end
        end
        LineWriteResponse: begin
          write_expect(register_address[line], register_data[line], 4'hf,
                       register_mask[line][1:0]);
          if (register_address[line] == AddrPush && register_mask[line][1:0] == RespOkay) begin
            pushes++;
            $display("%0d: job %0d pushed", cycle, pushes);
          end
        end
        LineRead: begin
          read_expect(register_address[line], register_data[line], register_mask[line],
                      $sformatf("register line %0d", line + 1));
        end
        LineDelay: repeat (int'(register_data[line])) @(negedge clk);
        LineSync: sync_event(int'(register_address[line]), int'(register_data[line]));
        default: ;
      endcase
    end
    registers_done = 1'b1;
  endtask

  // a sync line of the register sequence
  task automatic sync_event(input int event_code, input int argument);
    int job;
    case (event_code)
      EventReleaseInputs: begin
        hold_inputs = 1'b0;
        $display("%0d: input blocks released", cycle);
      end
      EventReleaseStatus: begin
        status_limit = argument > 0 ? argument : -1;
        if (argument > 0) begin
          $display("%0d: m_axis_status released for %0d records in all", cycle, argument);
        end else begin
          $display("%0d: m_axis_status released", cycle);
        end
      end
      EventIterating, EventRunning: begin
        if (!job_of_tag.exists(argument)) begin
          $fatal(1, "sync line names tag %02x, which no job has", argument);
        end
        job = job_of_tag[argument];
        if (event_code == EventIterating) begin
`ifndef TB_TOP_NO_TAPS
          while (!(u_taps.current_tag == argument && u_taps.ext_beats_of_job > 0)) @(negedge clk);
`else
          while (!block_end.exists(65536 * EstPort + job_number[job])) @(negedge clk);
          repeat (8000) @(negedge clk);
`endif
          $display("%0d: job tag %02x iterates", cycle, argument);
        end else begin
          check(job_retire_cycle[job] < 0 && records_got <= job, $sformatf(
                "job tag %02x retired before the register steps meant for its iterations ended",
                argument));
        end
      end
      EventTaken: begin
`ifndef TB_TOP_NO_TAPS
        while (taken_jobs.size() < argument) @(negedge clk);
`endif
        repeat (SettleCycles) @(negedge clk);
`ifndef TB_TOP_NO_TAPS
        check(taken_jobs.size() == argument, $sformatf(
              "the case needs %0d jobs taken by the scheduler here, %0d were taken",
              argument,
              taken_jobs.size()
              ));
`endif
      end
      EventRetired: begin
`ifndef TB_TOP_NO_TAPS
        // a job aborted before the scheduler took it retires with no pulse
        for (int earlier = 0; earlier < argument && earlier < job_count; earlier++) begin
          while (job_retire_cycle[earlier] < 0 && !job_skipped[earlier] &&
                 !(abort_cycle[earlier] >= 0 && earlier >= take_next)) begin
            @(negedge clk);
          end
        end
`else
        for (int earlier = 0; earlier < argument && earlier < job_count; earlier++) begin
          while (job_packets_got[earlier] < job_packets_expected[earlier]) @(negedge clk);
        end
`endif
        repeat (SettleCycles) @(negedge clk);
        $display("%0d: %0d jobs retired", cycle, argument);
      end
      EventRecords: begin
        while (records_got < argument) @(negedge clk);
      end
      default: $fatal(1, "unknown sync event %0d", event_code);
    endcase
  endtask

  // sinks with random backpressure
  int unsigned sink_random;
  logic [31:0] packet_now[$];
  int packets_got = 0;
  int packet_last_job = -1;
  int packet_last_iterations = 0;
  int job_last_bits[MaxJobs];
  int status_word = 0;
  bit status_valid_noted = 1'b0;
  int status_first_valid[MaxJobs];
  logic [31:0] record_words[MaxJobs][PFD_STATUS_BEATS];

  task automatic packet_done();
    logic [31:0] header = packet_now[0];
    int tag = int'(header[7:0]);
    int user = int'(header[10:8]);
    int key = 8 * tag + user;
    int job;
    int start;
    int length;
    bit mismatch = 1'b0;
    if (!job_of_tag.exists(tag)) begin
      check(1'b0, $sformatf("packet with header %h names tag %02x, which no job has", header, tag));
      return;
    end
    job = job_of_tag[tag];
    if (packet_start.exists(key)) begin
      start  = packet_start[key];
      length = packet_length[key];
    end else if (aborted_start.exists(key)) begin
      start  = aborted_start[key];
      length = aborted_length[key];
    end else begin
      check(1'b0, $sformatf(
            "packet of job tag %02x user %0d (header %h), which the model does not send",
            tag,
            user,
            header
            ));
      return;
    end
    check(!packet_seen.exists(key), $sformatf("second packet of job tag %02x user %0d", tag, user));
    packet_seen[key] = 1'b1;
    check(packet_now.size() == length, $sformatf(
          "packet of job tag %02x user %0d has %0d words, expected %0d",
          tag,
          user,
          packet_now.size(),
          length
          ));
    for (int word = 0; word < length && word < packet_now.size(); word++) begin
      if (packet_now[word] !== packet_words[start+word]) begin
        if (!mismatch) begin
          check(1'b0, $sformatf(
                "packet of job tag %02x user %0d word %0d is %h, expected %h",
                tag,
                user,
                word,
                packet_now[word],
                packet_words[start+word]
                ));
        end
        mismatch = 1'b1;
      end
    end
    if (!mismatch) checks++;
    check(job >= packet_last_job, $sformatf(
          "packet of job tag %02x after a packet of a later job", tag));
    check(job != packet_last_job || int'(header[15:12]) >= packet_last_iterations, $sformatf(
          "packet of user %0d released after %0d iterations follows one released after %0d",
          user,
          header[15:12],
          packet_last_iterations
          ));
    packet_last_job = job;
    packet_last_iterations = int'(header[15:12]);
    job_packets_got[job]++;
    job_last_bits[job] = cycle;
    if (packet_start.exists(key)) packets_got++;
  endtask

  // status word 3 against the job's last input beat and its retirement, and the bounds of the ports
  task automatic record_cycles(input int job);
    int code = int'(record_words[job][0][11:8]);
    int reported = int'(record_words[job][3]);
    int last_input = job_last_beat[job];
    int to_status = status_first_valid[job] - last_input;
    int to_bits = job_last_bits[job] - last_input;
    int to_retire = -1;
    bit completed = code == PFD_ST_OK || code == PFD_ST_CRC;
    bit stopped = code == PFD_ST_TIMEOUT || job_inject[job] == "abort_receiving" ||
        job_inject[job].substr(0, 7) == "timeout_";
    // reception stopped by an abort or the input watchdog
    if (stopped) begin
      check(reported == 0, $sformatf(
            "job tag %02x (status %0d) had its reception stopped and reports %0d cycles, expected zero",
            job_tag[job],
            code,
            reported
            ));
`ifndef TB_TOP_NO_TAPS
      check(job_retire_cycle[job] >= 0 && job_retire_value[job] == 0, $sformatf(
            "job tag %02x: sch_retire_cycles %0d for a stopped reception, expected zero",
            job_tag[job],
            job_retire_value[job]
            ));
`endif
      $display("MEASURE job tag %02x: status code %0d, reception stopped, reported %0d", job_tag[job],
               code, reported);
      return;
    end
    if (code == PFD_ST_INVALID || last_input < 0) begin
      check(reported == 0, $sformatf(
            "job tag %02x (status %0d) bound no input and reports %0d cycles, expected zero",
            job_tag[job],
            code,
            reported
            ));
      check(!completed, $sformatf(
            "job tag %02x completed and none of its input beats was seen", job_tag[job]));
      return;
    end
`ifndef TB_TOP_NO_TAPS
    if (job_retire_cycle[job] >= 0) begin
      to_retire = job_retire_cycle[job] - last_input;
      check(job_retire_value[job] == reported, $sformatf(
            "job tag %02x: sch_retire_cycles %0d, status word 3 %0d",
            job_tag[job],
            job_retire_value[job],
            reported
            ));
      check(reported == to_retire, $sformatf(
            "job tag %02x (status %0d) reports %0d cycles, last input beat %0d and retirement %0d give %0d",
            job_tag[job],
            code,
            reported,
            last_input,
            job_retire_cycle[job],
            to_retire
            ));
    end else begin
      check(1'b0, $sformatf("record of job tag %02x with no retirement before it", job_tag[job]));
    end
`endif
    $display(
        "MEASURE job tag %02x: status code %0d, last input beat at cycle %0d, status record +%0d, last bit +%0d, reported %0d, retirement +%0d",
        job_tag[job], code, last_input, to_status, completed ? to_bits : -1, reported, to_retire);
    check(reported <= to_status, $sformatf(
          "job tag %02x reports %0d cycles, its record was offered %0d cycles after its last input beat",
          job_tag[job],
          reported,
          to_status
          ));
    if (!completed) return;
    check(job_last_bits[job] >= 0 && reported >= to_bits, $sformatf(
          "job tag %02x reports %0d cycles, its last bit left %0d cycles after its last input beat",
          job_tag[job],
          reported,
          to_bits
          ));
    if (status_target > 0) begin
      check(to_status <= status_target, $sformatf(
            "job tag %02x: status record %0d cycles after the last input, target %0d",
            job_tag[job],
            to_status,
            status_target
            ));
    end
    if (bits_target > 0) begin
      check(to_bits <= bits_target, $sformatf(
            "job tag %02x: last bit %0d cycles after the last input, target %0d",
            job_tag[job],
            to_bits,
            bits_target
            ));
    end
  endtask

  task automatic status_beat(input logic [31:0] data, input logic last);
    int index = PFD_STATUS_BEATS * records_got + status_word;
    int job = records_got;
    if (records_got >= record_count) begin
      check(1'b0, $sformatf("status word %h beyond the %0d records of the case", data, record_count
            ));
      return;
    end
    record_words[job][status_word] = data;
    check(last === status_last_expected[index], $sformatf(
          "record %0d word %0d: tlast %b", job, status_word, last));
    check(((data ^ status_expected[index]) & status_mask[index]) === 32'd0, $sformatf(
          "record %0d (job tag %02x) word %0d is %h, expected %h under mask %h",
          job,
          job_tag[job],
          status_word,
          data,
          status_expected[index],
          status_mask[index]
          ));
    if (status_word == 0 && job_inject[job] != "abort") begin
      check(job_packets_got[job] == job_packets_expected[job], $sformatf(
            "record of job tag %02x leaves after %0d of its %0d packets",
            job_tag[job],
            job_packets_got[job],
            job_packets_expected[job]
            ));
    end
    if (status_word == PFD_STATUS_BEATS - 1) begin
      record_cycles(job);
      records_got++;
      status_valid_noted = 1'b0;
      status_word = 0;
      $display("%0d: status record %0d of %0d: %h %h %h %h", cycle, records_got, record_count,
               record_words[job][0], record_words[job][1], record_words[job][2],
               record_words[job][3]);
    end else begin
      status_word++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_bits_tready   <= 1'b0;
      m_axis_status_tready <= 1'b0;
    end else begin
      if (m_axis_bits_tvalid && m_axis_bits_tready) begin
        last_activity = cycle;
        packet_now.push_back(m_axis_bits_tdata);
        if (m_axis_bits_tlast) begin
          packet_done();
          packet_now.delete();
        end
      end
      if (m_axis_status_tvalid && !status_valid_noted && records_got < MaxJobs) begin
        status_first_valid[records_got] = cycle;
        status_valid_noted = 1'b1;
      end
      if (m_axis_status_tvalid && m_axis_status_tready) begin
        last_activity = cycle;
        status_beat(m_axis_status_tdata, m_axis_status_tlast);
      end
      sink_random = next_random(sink_random);
      m_axis_bits_tready <= sink_random % 100 >= stall_percent;
      sink_random = next_random(sink_random);
      m_axis_status_tready <= (status_limit < 0 || PFD_STATUS_BEATS * records_got + status_word <
                               PFD_STATUS_BEATS * status_limit) && sink_random % 100 >= stall_percent;
    end
  end

  int tap_missing = 0;
  int tap_errors = 0;

`ifndef TB_TOP_NO_TAPS
  // a take goes to the oldest pushed job after the last one taken that has not been aborted, and
  // retirements follow the takes in order
  always @(posedge clk) begin
    int job;
    if (rst_n) begin
      if (u_dut.sch_bind_valid) begin
        job = taken_jobs.size() > 0 ? taken_jobs[taken_jobs.size()-1] : -1;
        check(job >= 0 && int'(u_dut.sch_bind_block) == job_number[job], $sformatf(
              "block %0d announced after the take of job %0d", u_dut.sch_bind_block, job));
      end
      if (u_dut.sch_job_take) begin
        while (take_next < job_count && abort_cycle[take_next] >= 0) begin
          job_skipped[take_next] = 1'b1;
          take_next++;
        end
        check(take_next < job_count, "pfd_sch takes a job and no job of the case is left");
        taken_jobs.push_back(take_next);
        take_next++;
      end
      if (u_dut.sch_retire_valid) begin
        if (retire_next < taken_jobs.size() && taken_jobs[retire_next] < MaxJobs) begin
          job = taken_jobs[retire_next];
          job_retire_cycle[job] = cycle;
          job_retire_value[job] = int'(u_dut.sch_retire_cycles);
        end else begin
          check(1'b0, "sch_retire_valid with no taken job left");
        end
        retire_next++;
      end
    end
  end
`endif

  // watchdogs
  task automatic report_state();
    $display(
        "state at cycle %0d: %0d of %0d records, %0d of %0d packets, %0d words of a packet open",
        cycle, records_got, record_count, packets_got, packet_count, packet_now.size());
    for (int port = 0; port < Ports; port++) begin
      $display("  port %0d: %0d beats taken, %0d left, %0d stalled cycles", port,
               port_accepted[port], port_beats[port].size(), port_stalls[port]);
    end
    $display("  s_axi: aw %b%b w %b%b b %b%b ar %b%b r %b%b, %s", s_axi_awvalid, s_axi_awready,
             s_axi_wvalid, s_axi_wready, s_axi_bvalid, s_axi_bready, s_axi_arvalid, s_axi_arready,
             s_axi_rvalid, s_axi_rready, axil_busy ? "an access is open" : "idle");
  endtask

  always @(posedge clk) begin
    if (cycle == max_cycles || (rst_n && cycle - last_activity == idle_limit)) begin
      $display("ERROR %0d: watchdog expired (%s)", cycle, cycle == max_cycles ? $sformatf
               ("limit of %0d cycles", max_cycles) : $sformatf
               ("no transfer on any port for %0d cycles", idle_limit));
      report_state();
`ifndef TB_TOP_NO_TAPS
      u_taps.report_progress();
      u_taps.finish(tap_missing);
`endif
      $display("TEST FAILED tb_top %s: watchdog", case_name);
      $fatal(1, "watchdog expired");
    end
  end

  // abort of a job while it decodes
  task automatic abort_job(input int job);
`ifndef TB_TOP_NO_TAPS
    while (!(u_taps.current_tag == job_tag[job] && u_taps.ext_beats_of_job > 0)) @(negedge clk);
`else
    while (!block_end.exists(65536 * EstPort + job_number[job])) @(negedge clk);
    repeat (8000) @(negedge clk);
`endif
    write_expect(AddrAbort, 32'(job_tag[job] & 8'hff), 4'hf, RespOkay);
    abort_answer[job] = axil_write_answer;
    $display("%0d: job tag %02x aborted", cycle, job_tag[job]);
  endtask

  // abort of a job while its estimates block is being received
  localparam int AbortEstimateBeats = 8192;

  task automatic abort_receiving_job(input int job);
    while (job_est_beats[job] < AbortEstimateBeats) @(negedge clk);
    write_expect(AddrAbort, 32'(job_tag[job] & 8'hff), 4'hf, RespOkay);
    $display("%0d: job tag %02x aborted after %0d beats of its estimates", cycle, job_tag[job],
             job_est_beats[job]);
  endtask

  // end of the case
  task automatic final_checks();
    logic [31:0] data;
    logic [1:0] response;
    int drained = 0;
    while (!sources_idle() && drained < DrainLimit) begin
      @(negedge clk);
      drained++;
    end
    for (int port = 0; port < Ports; port++) begin
      check(port_beats[port].size() == 0, $sformatf(
            "port %0d still holds %0d beats after the last record", port, port_beats[port].size()));
      $display("input port %0d: %0d beats taken, held off for %0d cycles", port,
               port_accepted[port], port_stalls[port]);
    end
    for (int index = 0; index < final_address.size(); index++) begin
      read_expect(final_address[index], final_value[index], 32'hffff_ffff, "counter at the end");
    end
    read_expect(AddrStatus, 32'd0, 32'h0001_031f, "STATUS after the last record");
    read_expect(AddrPushCount, 32'(pushes), 32'hffff_ffff, "PUSH_COUNT");
    check(irq === 1'b1, "irq low after status records left with IRQ_ENABLE bit 0 set");
    read_expect(AddrIrqStatus, 32'd1, 32'd1, "IRQ_STATUS bit 0 after the records");
    write_expect(AddrIrqStatus, 32'd1, 4'hf, RespOkay);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq high after IRQ_STATUS bit 0 was cleared");
    read_expect(AddrIrqStatus, 32'd0, 32'd1, "IRQ_STATUS bit 0 after its clear");
    if (register_checks) begin
      trellis_reset_table();
      write_expect(AddrCtrl, 32'd0, 4'h1, RespSlvErr);
      read_expect(AddrCtrl, 32'd1, 32'hffff_ffff, "CTRL after a partial write");
      write_expect(AddrUnmapped, 32'd5, 4'hf, RespSlvErr);
      axil_read(AddrUnmapped, data, response);
      check(response === RespSlvErr, $sformatf(
            "read of unmapped %03h: response %0d", AddrUnmapped, response));
      write_expect(AddrId, 32'd0, 4'hf, RespOkay);
      read_expect(AddrId, IdValue, 32'hffff_ffff, "ID after a write");
    end
    repeat (QuietCycles) @(negedge clk);
    check(packet_now.size() == 0, $sformatf("%0d words of an unfinished packet", packet_now.size()
          ));
  endtask

  int streams_at = 0;
  int reset_after_bits = 0;
  bit reset_done = 1'b0;
  bit reset_hit = 1'b0;
  int bits_beats = 0;

  // a reset in mid-traffic, once, after a number of bit beats of the first run
  always @(posedge clk) begin
    if (rst_n && m_axis_bits_tvalid && m_axis_bits_tready) bits_beats++;
    if (reset_after_bits > 0 && !reset_done && bits_beats == reset_after_bits) begin
      reset_done = 1'b1;
      #0.7 rst_n = 1'b0;
      $display(
          "%0d: reset asserted in mid-traffic, %0d bit beats and %0d records into the first run",
          cycle, bits_beats, records_got);
      reset_hit = 1'b1;
    end
  end

  // state of the models before a run
  task automatic clear_run();
    for (int port = 0; port < Ports; port++) begin
      port_beats[port].delete();
      port_owner[port].delete();
      port_go[port] = 1'b0;
      port_number[port] = 16'd0;
    end
    block_end.delete();
    est_done_job = -1;
    packet_seen.delete();
    packet_now.delete();
    for (int job = 0; job < MaxJobs; job++) begin
      job_packets_got[job] = 0;
      job_last_bits[job] = -1;
      status_first_valid[job] = -1;
      job_last_beat[job] = -1;
      abort_cycle[job] = -1;
      abort_answer[job] = -1;
      job_retire_cycle[job] = -1;
      job_retire_value[job] = 0;
      job_skipped[job] = 1'b0;
      job_est_beats[job] = 0;
    end
    taken_jobs.delete();
    take_next = 0;
    retire_next = 0;
    packets_got = 0;
    packet_last_job = -1;
    packet_last_iterations = 0;
    records_got = 0;
    status_word = 0;
    status_valid_noted = 1'b0;
    pushes = 0;
  endtask

  `include "tb_top_ctl.sv"
  `include "tb_top_flush.sv"

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "no +vectors=DIR");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("stall_percent=%d", stall_percent));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("idle_limit=%d", idle_limit));
    void'($value$plusargs("status_target=%d", status_target));
    void'($value$plusargs("bits_target=%d", bits_target));
    void'($value$plusargs("reset_after_bits=%d", reset_after_bits));
    stray_block = $test$plusargs("unqueued_block");
    register_checks = $test$plusargs("register_checks");
    trace_axil = $test$plusargs("trace_axil");
    trace_blocks = $test$plusargs("trace_blocks");
    aligned_blocks = $test$plusargs("aligned_blocks");
    void'($value$plusargs("block_period=%d", block_period));
    push_after_record = $test$plusargs("push_after_record");
    registers_with_blocks = $test$plusargs("registers_with_blocks");
    hold_inputs = $test$plusargs("hold_inputs");
    hold_status = $test$plusargs("hold_status");
    if (hold_status) status_limit = 0;
    antennas_after_estimates = $test$plusargs("antennas_after_estimates");
    case_name = vector_dir;
    for (int index = case_name.len() - 1; index >= 0; index--) begin
      if (case_name[index] == "/") begin
        case_name = case_name.substr(index + 1, case_name.len() - 1);
        break;
      end
    end
    sink_random = 32'h9e37_79b9 ^ (seed * 32'd747796405) | 32'd1;
    for (int port = 0; port < Ports; port++) begin
      port_random[port] = (32'h2545_f491 * (seed + 1) + 32'd977 * port) | 32'd1;
      port_stalls[port] = 0;
      port_accepted[port] = 0;
      in_valid[port] = 1'b0;
      in_data[port] = 32'd0;
      in_user[port] = 25'd0;
      in_last[port] = 1'b0;
    end
    clear_run();
    s_axi_awvalid = 1'b0;
    s_axi_awaddr = 12'd0;
    s_axi_wvalid = 1'b0;
    s_axi_wdata = 32'd0;
    s_axi_wstrb = 4'd0;
    s_axi_bready = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_araddr = 12'd0;
    s_axi_rready = 1'b0;
    m_axis_bits_tready = 1'b0;
    m_axis_status_tready = 1'b0;

    load_vectors();
    options = "";
    if (stray_block) options = {options, ", a block with no job first"};
    if (aligned_blocks) options = {options, ", antenna blocks aligned to the estimates"};
    if (block_period > 0) options = {options, $sformatf(", one block every %0d cycles", block_period)};
    if (push_after_record) options = {options, ", each push after the previous job's record"};
    if (registers_with_blocks) options = {options, ", registers played beside the blocks"};
    if (hold_inputs) options = {options, ", blocks held until released"};
    if (hold_status) options = {options, ", m_axis_status stalled until released"};
    if (antennas_after_estimates) options = {options, ", antenna blocks after the estimates"};
    if (reset_after_bits > 0) begin
      options = {options, $sformatf(", reset after %0d bit beats", reset_after_bits)};
    end
    $display("case %s, seed %0d, input gaps %0d%%, output stalls %0d%%%s", case_name, seed,
             gap_percent, stall_percent, options);
    if (ctl_test != "") ctl_main();

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    do begin

      // reset, released at a falling edge
      repeat (10) @(negedge clk);
      if (reset_hit) begin
        clear_run();
        s_axi_awvalid = 1'b0;
        s_axi_wvalid = 1'b0;
        s_axi_bready = 1'b0;
        s_axi_arvalid = 1'b0;
        s_axi_rready = 1'b0;
        reset_hit = 1'b0;
        $display("%0d: reset released, the case runs again from the start", cycle);
      end
      rst_n = 1'b1;
      first_access();
      reset_values();

      // MAC: registers, tables and jobs, then the blocks
      write_expect(AddrIrqEnable, 32'd1, 4'hf, RespOkay);
      registers_done = 1'b0;
      if (push_after_record) begin
        // later pushes wait for records, so the blocks start with the first push
        fork
          play_registers();
        join_none
        wait (pushes > 0);
      end else if (registers_with_blocks) begin
        // each job's blocks wait for its push
        fork
          play_registers();
        join_none
      end else begin
        play_registers();
      end
      for (int job = 0; job < job_count; job++) begin
        if (job_inject[job] == "abort") begin
          fork
            automatic int aborted = job;
            abort_job(aborted);
          join_none
        end
        if (job_inject[job] == "abort_receiving") begin
          fork
            automatic int aborted = job;
            abort_receiving_job(aborted);
          join_none
        end
      end
      streams_at = cycle;
      for (int port = 0; port < Ports; port++) begin
        port_beats[port] = port_file[port];
        port_owner[port] = port_owner_file[port];
        port_go[port] = 1'b1;
      end
      $display("%0d: blocks start on the input ports", cycle);
      while (records_got < record_count && !reset_hit) @(negedge clk);
    end while (reset_hit);

    // every packet leaves before its job's record, so none can follow the last record
    check(packets_got == packet_count, $sformatf(
          "%0d of the %0d packets of the model had left when the last record left",
          packets_got,
          packet_count
          ));
    $display("%0d: every record has left (%0d cycles after the blocks started)", cycle,
             cycle - streams_at);
    wait (registers_done);
    final_checks();

`ifndef TB_TOP_NO_TAPS
    u_taps.finish(tap_missing);
    tap_errors = u_taps.errors;
`endif
    if (errors == 0 && tap_errors == 0 && tap_missing == 0 && checks > 0) begin
      $display("TEST PASSED tb_top %s: %0d checks, %0d records, %0d packets, %0d cycles",
               case_name, checks, records_got, packets_got, cycle);
    end else begin
      $display("TEST FAILED tb_top %s: %0d errors, %0d tap errors, %0d tap streams incomplete",
               case_name, errors, tap_errors, tap_missing);
      $fatal(1, "tb_top %s failed", case_name);
    end
    $finish;
  end

endmodule
