module tb_common;

  localparam int ClockPeriod = 10;
  localparam int SpCount = 3;
  localparam int SpWidthMax = 100;
  localparam int SpAddrMax = 10;
  localparam int TpCount = 2;
  localparam int TpWidthMax = 100;
  localparam int TpAddrMax = 8;
  localparam int FifoDepth = 8;
  localparam int FifoWidth = 16;
  localparam int SkidWidth = 16;
  localparam int LocalFanout = 3;

  // single-port instances: flops, macro rows, macro columns
  localparam int SpDepth[SpCount] = '{64, 600, 48};
  localparam int SpWidth[SpCount] = '{36, 70, 100};
  // two-port instances: flops, register file rows and columns
  localparam int TpDepth[TpCount] = '{32, 200};
  localparam int TpWidth[TpCount] = '{24, 100};

  logic clk = 1'b0;
  logic rst_n;
  logic dut_rst_n;

  int   checks = 0;
  int   errors = 0;

  always #(ClockPeriod / 2) clk = ~clk;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // reset synchronizer
  pfd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(dut_rst_n)
  );

  // local reset release, beside the synchronizer so that both release on the same edge
  wire [LocalFanout-1:0] local_rst_n;

  pfd_rst_local #(
      .FANOUT(LocalFanout)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(local_rst_n)
  );

  // single-port RAMs
  logic                  sp_en   [SpCount];
  logic                  sp_we   [SpCount];
  logic [ SpAddrMax-1:0] sp_addr [SpCount];
  logic [SpWidthMax-1:0] sp_wdata[SpCount];
  wire  [SpWidthMax-1:0] sp_rdata[SpCount];
  wire                   sp_perr [SpCount];

  pfd_ram_sp #(
      .DEPTH(64),
      .WIDTH(36)
  ) u_ram_flops (
      .clk  (clk),
      .rst_n(dut_rst_n),
      .en   (sp_en[0]),
      .we   (sp_we[0]),
      .addr (sp_addr[0][5:0]),
      .wdata(sp_wdata[0][35:0]),
      .rdata(sp_rdata[0][35:0]),
      .perr (sp_perr[0])
  );

  pfd_ram_sp #(
      .DEPTH(600),
      .WIDTH(70)
  ) u_ram_rows (
      .clk  (clk),
      .rst_n(dut_rst_n),
      .en   (sp_en[1]),
      .we   (sp_we[1]),
      .addr (sp_addr[1][9:0]),
      .wdata(sp_wdata[1][69:0]),
      .rdata(sp_rdata[1][69:0]),
      .perr (sp_perr[1])
  );

  pfd_ram_sp #(
      .DEPTH(48),
      .WIDTH(100)
  ) u_ram_columns (
      .clk  (clk),
      .rst_n(dut_rst_n),
      .en   (sp_en[2]),
      .we   (sp_we[2]),
      .addr (sp_addr[2][5:0]),
      .wdata(sp_wdata[2][99:0]),
      .rdata(sp_rdata[2][99:0]),
      .perr (sp_perr[2])
  );

  assign sp_rdata[0][SpWidthMax-1:36] = '0;
  assign sp_rdata[1][SpWidthMax-1:70] = '0;

  // two-port RAMs
  logic                  tp_wr_en  [TpCount];
  logic [ TpAddrMax-1:0] tp_wr_addr[TpCount];
  logic [TpWidthMax-1:0] tp_wr_data[TpCount];
  logic                  tp_rd_en  [TpCount];
  logic [ TpAddrMax-1:0] tp_rd_addr[TpCount];
  wire  [TpWidthMax-1:0] tp_rd_data[TpCount];
  wire                   tp_perr   [TpCount];

  pfd_ram_tp #(
      .DEPTH(32),
      .WIDTH(24)
  ) u_ram_tp_flops (
      .clk    (clk),
      .rst_n  (dut_rst_n),
      .wr_en  (tp_wr_en[0]),
      .wr_addr(tp_wr_addr[0][4:0]),
      .wr_data(tp_wr_data[0][23:0]),
      .rd_en  (tp_rd_en[0]),
      .rd_addr(tp_rd_addr[0][4:0]),
      .rd_data(tp_rd_data[0][23:0]),
      .perr   (tp_perr[0])
  );

  pfd_ram_tp #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_ram_tp_macros (
      .clk    (clk),
      .rst_n  (dut_rst_n),
      .wr_en  (tp_wr_en[1]),
      .wr_addr(tp_wr_addr[1][7:0]),
      .wr_data(tp_wr_data[1][99:0]),
      .rd_en  (tp_rd_en[1]),
      .rd_addr(tp_rd_addr[1][7:0]),
      .rd_data(tp_rd_data[1][99:0]),
      .perr   (tp_perr[1])
  );

  assign tp_rd_data[0][TpWidthMax-1:24] = '0;

  // fifo and skid buffer
  logic                 fifo_in_valid;
  logic                 fifo_in_ready;
  logic [FifoWidth-1:0] fifo_in_data;
  logic                 fifo_out_valid;
  logic                 fifo_out_ready;
  logic [FifoWidth-1:0] fifo_out_data;
  logic [          3:0] fifo_count;

  pfd_fifo #(
      .DEPTH(FifoDepth),
      .WIDTH(FifoWidth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (dut_rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  logic                 skid_in_valid;
  logic                 skid_in_ready;
  logic [SkidWidth-1:0] skid_in_data;
  logic                 skid_out_valid;
  logic                 skid_out_ready;
  logic [SkidWidth-1:0] skid_out_data;

  pfd_skid #(
      .WIDTH(SkidWidth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (dut_rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  // stimulus helpers
  function automatic logic [SpWidthMax-1:0] random_word(input int width);
    logic [SpWidthMax-1:0] word;
    for (int bit_index = 0; bit_index < SpWidthMax; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word & ((SpWidthMax'(1) << width) - 1);
  endfunction

  task automatic idle_all();
    for (int index = 0; index < SpCount; index++) begin
      sp_en[index] = 1'b0;
      sp_we[index] = 1'b0;
      sp_addr[index] = '0;
      sp_wdata[index] = '0;
    end
    for (int index = 0; index < TpCount; index++) begin
      tp_wr_en[index]   = 1'b0;
      tp_rd_en[index]   = 1'b0;
      tp_wr_addr[index] = '0;
      tp_rd_addr[index] = '0;
      tp_wr_data[index] = '0;
    end
    fifo_in_valid  = 1'b0;
    fifo_in_data   = '0;
    fifo_out_ready = 1'b0;
    skid_in_valid  = 1'b0;
    skid_in_data   = '0;
    skid_out_ready = 1'b0;
  endtask

  // reset, its synchronizer and the local release: release after exactly two rising edges
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(dut_rst_n === 1'b0, "synchronized reset not asserted at once");
    check(local_rst_n === '0, $sformatf("local reset not asserted at once: %b", local_rst_n));
    repeat (cycles) begin
      @(negedge clk);
      check(dut_rst_n === 1'b0, "synchronized reset released under rst_n");
      check(local_rst_n === '0, $sformatf("local reset released under rst_n: %b", local_rst_n));
      check(fifo_in_ready === 1'b0 && fifo_out_valid === 1'b0, "fifo handshakes in reset");
      check(skid_in_ready === 1'b0 && skid_out_valid === 1'b0, "skid handshakes in reset");
    end
    rst_n = 1'b1;
    expect_release();
  endtask

  task automatic expect_release();
    int edges = 0;
    while (dut_rst_n !== 1'b1 && edges < 5) begin
      check(local_rst_n === '0, $sformatf("local reset released early: %b", local_rst_n));
      @(posedge clk);
      edges++;
      #1;
    end
    check(edges == 2, $sformatf("synchronized reset released after %0d edges", edges));
    check(local_rst_n === '1, $sformatf("local reset %b after %0d edges", local_rst_n, edges));
  endtask

  // a low pulse of rst_n that starts and ends between two rising edges, in either phase of clk
  task automatic apply_pulse(input bit high_phase);
    @(negedge clk);
    if (high_phase) @(posedge clk);
    #1 rst_n = 1'b0;
    #1;
    check(dut_rst_n === 1'b0, "synchronized reset not asserted by a short pulse");
    check(local_rst_n === '0, $sformatf("local reset not asserted by a short pulse: %b", local_rst_n));
    rst_n = 1'b1;
    expect_release();
  endtask

  // single-port RAM: random traffic against a model
  task automatic test_ram_sp(input int index, input int cycles);
    logic [SpWidthMax-1:0] model[int];
    logic [SpWidthMax-1:0] expected;
    logic [SpWidthMax-1:0] held;
    bit expect_read;
    bit first_read;
    int address;
    int depth;
    int width;

    depth = SpDepth[index];
    width = SpWidth[index];
    expect_read = 1'b0;
    first_read = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (expect_read) begin
        check(sp_rdata[index] === expected, $sformatf(
              "ram_sp %0d: read %h, expected %h", index, sp_rdata[index], expected));
        check(sp_perr[index] === 1'b0, $sformatf("ram_sp %0d: perr on a clean word", index));
        held = expected;
        first_read = 1'b0;
      end else if (!first_read) begin
        check(sp_rdata[index] === held, $sformatf(
              "ram_sp %0d: read data moved without a read", index));
      end
      expect_read = 1'b0;
      address = $urandom_range(depth - 1);
      sp_en[index] = ($urandom_range(3) != 0);
      sp_we[index] = !model.exists(address) || ($urandom_range(1) == 0);
      sp_addr[index] = SpAddrMax'(address);
      sp_wdata[index] = random_word(width);
      if (sp_en[index] && sp_we[index]) begin
        model[address] = sp_wdata[index];
      end else if (sp_en[index]) begin
        expected = model[address];
        expect_read = 1'b1;
      end
    end
    @(negedge clk);
    sp_en[index] = 1'b0;
    if (expect_read) begin
      check(sp_rdata[index] === expected, $sformatf(
            "ram_sp %0d: read %h, expected %h", index, sp_rdata[index], expected));
    end
  endtask

  task automatic sp_write(input int index, input int address, input logic [SpWidthMax-1:0] data);
    @(negedge clk);
    sp_en[index] = 1'b1;
    sp_we[index] = 1'b1;
    sp_addr[index] = SpAddrMax'(address);
    sp_wdata[index] = data;
    @(negedge clk);
    sp_en[index] = 1'b0;
    sp_we[index] = 1'b0;
  endtask

  task automatic sp_read_check(input int index, input int address,
                               input logic [SpWidthMax-1:0] expected, input bit expected_error,
                               input string what);
    @(negedge clk);
    sp_en[index]   = 1'b1;
    sp_we[index]   = 1'b0;
    sp_addr[index] = SpAddrMax'(address);
    @(negedge clk);
    sp_en[index] = 1'b0;
    check(sp_rdata[index] === expected, $sformatf(
          "ram_sp %0d %s: read %h, expected %h", index, what, sp_rdata[index], expected));
    check(sp_perr[index] === expected_error, $sformatf(
          "ram_sp %0d %s: perr %b, expected %b", index, what, sp_perr[index], expected_error));
    @(negedge clk);
    check(sp_perr[index] === 1'b0, $sformatf(
          "ram_sp %0d %s: perr longer than one cycle", index, what));
  endtask

  // stored bits are flipped through the documented paths; the tiling is the one the size rule gives
  task automatic test_ram_sp_parity();
    logic [SpWidthMax-1:0] data;
    logic [SpWidthMax-1:0] other;

    // flops, 64 x (36 + 5)
    data = random_word(36);
    sp_write(0, 17, data);
    sp_read_check(0, 17, data, 1'b0, "flops clean");
    u_ram_flops.g_flops.mem[17][9] = ~u_ram_flops.g_flops.mem[17][9];
    sp_read_check(0, 17, data ^ (SpWidthMax'(1) << 9), 1'b1, "flops data bit");
    u_ram_flops.g_flops.mem[17][9]  = ~u_ram_flops.g_flops.mem[17][9];
    u_ram_flops.g_flops.mem[17][38] = ~u_ram_flops.g_flops.mem[17][38];
    sp_read_check(0, 17, data, 1'b1, "flops parity bit");
    sp_write(0, 17, data);
    sp_read_check(0, 17, data, 1'b0, "flops rewritten");

    // fakeram_256x128, 3 rows x 1 column, word 520 in row 2
    other = random_word(70);
    sp_write(1, 520 - 256, other);
    data = random_word(70);
    sp_write(1, 520, data);
    sp_read_check(1, 520, data, 1'b0, "rows clean");
    u_ram_rows.g_macros.g_row[2].g_col[0].g_macro.u_macro.mem[8][66] =
        ~u_ram_rows.g_macros.g_row[2].g_col[0].g_macro.u_macro.mem[8][66];
    sp_read_check(1, 520, data ^ (SpWidthMax'(1) << 66), 1'b1, "rows data bit");
    sp_read_check(1, 520 - 256, other, 1'b0, "rows same word in row 1");
    sp_write(1, 520, data);
    sp_read_check(1, 520, data, 1'b0, "rows rewritten");

    // fakeram7_128x64, 1 row x 2 columns, word bits 64 and up in column 1
    data = random_word(100);
    sp_write(2, 40, data);
    sp_read_check(2, 40, data, 1'b0, "columns clean");
    u_ram_columns.g_macros.g_row[0].g_col[1].g_macro.u_macro.mem[40][70-64] =
        ~u_ram_columns.g_macros.g_row[0].g_col[1].g_macro.u_macro.mem[40][70-64];
    sp_read_check(2, 40, data ^ (SpWidthMax'(1) << 70), 1'b1, "columns data bit");
    sp_write(2, 40, data);
    u_ram_columns.g_macros.g_row[0].g_col[1].g_macro.u_macro.mem[40][112-64] =
        ~u_ram_columns.g_macros.g_row[0].g_col[1].g_macro.u_macro.mem[40][112-64];
    sp_read_check(2, 40, data, 1'b1, "columns last parity bit");
    sp_write(2, 40, data);
    sp_read_check(2, 40, data, 1'b0, "columns rewritten");
  endtask

  // two-port RAM: reads and writes in the same cycle, a read of the word being written gives the old word
  task automatic test_ram_tp(input int index, input int cycles);
    logic [TpWidthMax-1:0] model[int];
    logic [TpWidthMax-1:0] expected;
    bit expect_read;
    int write_address;
    int read_address;
    int depth;
    int width;

    depth = TpDepth[index];
    width = TpWidth[index];
    expect_read = 1'b0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (expect_read) begin
        check(tp_rd_data[index] === expected, $sformatf(
              "ram_tp %0d: read %h, expected %h", index, tp_rd_data[index], expected));
        check(tp_perr[index] === 1'b0, $sformatf("ram_tp %0d: perr on a clean word", index));
      end
      expect_read = 1'b0;
      write_address = $urandom_range(depth - 1);
      read_address = ($urandom_range(3) == 0) ? write_address : $urandom_range(depth - 1);
      tp_wr_en[index] = ($urandom_range(2) != 0);
      tp_wr_addr[index] = TpAddrMax'(write_address);
      tp_wr_data[index] = random_word(width);
      tp_rd_en[index] = model.exists(read_address) && ($urandom_range(2) != 0);
      tp_rd_addr[index] = TpAddrMax'(read_address);
      if (tp_rd_en[index]) begin
        expected = model[read_address];
        expect_read = 1'b1;
      end
      if (tp_wr_en[index]) begin
        model[write_address] = tp_wr_data[index];
      end
    end
    @(negedge clk);
    tp_wr_en[index] = 1'b0;
    tp_rd_en[index] = 1'b0;
    if (expect_read) begin
      check(tp_rd_data[index] === expected, $sformatf(
            "ram_tp %0d: read %h, expected %h", index, tp_rd_data[index], expected));
    end
  endtask

  task automatic tp_write(input int index, input int address, input logic [TpWidthMax-1:0] data);
    @(negedge clk);
    tp_wr_en[index]   = 1'b1;
    tp_wr_addr[index] = TpAddrMax'(address);
    tp_wr_data[index] = data;
    @(negedge clk);
    tp_wr_en[index] = 1'b0;
  endtask

  task automatic tp_read_check(input int index, input int address,
                               input logic [TpWidthMax-1:0] expected, input bit expected_error,
                               input string what);
    @(negedge clk);
    tp_rd_en[index]   = 1'b1;
    tp_rd_addr[index] = TpAddrMax'(address);
    @(negedge clk);
    tp_rd_en[index] = 1'b0;
    check(tp_rd_data[index] === expected, $sformatf(
          "ram_tp %0d %s: read %h, expected %h", index, what, tp_rd_data[index], expected));
    check(tp_perr[index] === expected_error, $sformatf(
          "ram_tp %0d %s: perr %b, expected %b", index, what, tp_perr[index], expected_error));
  endtask

  task automatic test_ram_tp_parity();
    logic [TpWidthMax-1:0] data;

    // flops, 32 x (24 + 3)
    data = random_word(24);
    tp_write(0, 5, data);
    u_ram_tp_flops.g_flops.mem[5][23] = ~u_ram_tp_flops.g_flops.mem[5][23];
    tp_read_check(0, 5, data ^ (TpWidthMax'(1) << 23), 1'b1, "flops data bit");
    tp_write(0, 5, data);
    tp_read_check(0, 5, data, 1'b0, "flops rewritten");

    // fakeregfile_64x64, 4 rows x 2 columns, word 150 in row 2
    data = random_word(100);
    tp_write(1, 150, data);
    tp_read_check(1, 150, data, 1'b0, "macros clean");
    u_ram_tp_macros.g_macros.g_row[2].g_col[1].g_macro.u_macro.mem[150-128][80-64] =
        ~u_ram_tp_macros.g_macros.g_row[2].g_col[1].g_macro.u_macro.mem[150-128][80-64];
    tp_read_check(1, 150, data ^ (TpWidthMax'(1) << 80), 1'b1, "macros data bit");
    tp_write(1, 150, data);
    tp_read_check(1, 150, data, 1'b0, "macros rewritten");
  endtask

  // fifo and skid buffer: random pushes and pops with backpressure against queues
  task automatic test_streams(input int cycles, input int reset_at);
    logic [FifoWidth-1:0] fifo_model[$];
    logic [SkidWidth-1:0] skid_model[$];
    bit fifo_pushed;
    bit skid_pushed;
    int since_reset;
    int fifo_pops;
    int skid_pops;
    int cycle;

    fifo_pushed = 1'b0;
    skid_pushed = 1'b0;
    since_reset = 2;
    fifo_pops = 0;
    skid_pops = 0;
    cycle = 0;
    while (cycle < cycles || fifo_model.size() != 0 || skid_model.size() != 0) begin
      @(negedge clk);

      // outputs against the models
      check(int'(fifo_count) == fifo_model.size(), $sformatf(
            "fifo count %0d, model holds %0d", fifo_count, fifo_model.size()));
      check(fifo_out_valid == (fifo_model.size() != 0), "fifo out_valid");
      if (since_reset > 0) begin
        check(fifo_in_ready == (fifo_model.size() < FifoDepth), "fifo in_ready");
        check(skid_in_ready == (skid_model.size() < 2), "skid in_ready");
      end else begin
        check(!fifo_in_ready && !skid_in_ready, "ready in the first cycle after reset");
      end
      if (fifo_out_valid && fifo_model.size() != 0) begin
        check(fifo_out_data === fifo_model[0], $sformatf(
              "fifo data %h, expected %h", fifo_out_data, fifo_model[0]));
      end
      check(skid_out_valid == (skid_model.size() != 0), "skid out_valid");
      if (skid_out_valid && skid_model.size() != 0) begin
        check(skid_out_data === skid_model[0], $sformatf(
              "skid data %h, expected %h", skid_out_data, skid_model[0]));
      end

      // reset in mid-traffic
      if (cycle == reset_at) begin
        fifo_in_valid = 1'b0;
        skid_in_valid = 1'b0;
        apply_reset(3);
        fifo_model.delete();
        skid_model.delete();
        fifo_pushed = 1'b0;
        skid_pushed = 1'b0;
        since_reset = 0;
        cycle++;
        continue;
      end
      since_reset++;

      // next transfers; a valid that was not taken keeps its data, the tail drains
      if (cycle >= cycles) begin
        fifo_in_valid  = fifo_in_valid && !fifo_pushed;
        skid_in_valid  = skid_in_valid && !skid_pushed;
        fifo_out_ready = 1'b1;
        skid_out_ready = 1'b1;
      end else begin
        if (!fifo_in_valid || fifo_pushed) begin
          fifo_in_valid = ($urandom_range(9) < 6);
          fifo_in_data  = FifoWidth'($urandom);
        end
        if (!skid_in_valid || skid_pushed) begin
          skid_in_valid = ($urandom_range(9) < 7);
          skid_in_data  = SkidWidth'($urandom);
        end
        fifo_out_ready = ($urandom_range(1) == 0);
        skid_out_ready = ($urandom_range(3) != 0);
      end

      fifo_pushed = fifo_in_valid && fifo_in_ready;
      skid_pushed = skid_in_valid && skid_in_ready;
      if (fifo_out_valid && fifo_out_ready) begin
        void'(fifo_model.pop_front());
        fifo_pops++;
      end
      if (fifo_pushed) begin
        fifo_model.push_back(fifo_in_data);
      end
      if (skid_out_valid && skid_out_ready) begin
        void'(skid_model.pop_front());
        skid_pops++;
      end
      if (skid_pushed) begin
        skid_model.push_back(skid_in_data);
      end
      cycle++;
      if (cycle > cycles + 50) begin
        check(1'b0, "streams did not drain");
        break;
      end
    end
    @(negedge clk);
    idle_all();
    check(fifo_pops > cycles / 4, $sformatf("fifo moved only %0d words", fifo_pops));
    check(skid_pops > cycles / 4, $sformatf("skid moved only %0d words", skid_pops));
  endtask

  // the skid buffer moves one word per cycle when nothing stalls
  task automatic test_skid_rate(input int cycles);
    int moved;
    bit pushed;
    logic [SkidWidth-1:0] next_in;
    logic [SkidWidth-1:0] next_out;

    moved = 0;
    next_in = 0;
    next_out = 0;
    @(negedge clk);
    skid_out_ready = 1'b1;
    skid_in_valid  = 1'b1;
    skid_in_data   = next_in;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      pushed = skid_in_valid && skid_in_ready;
      if (skid_out_valid && skid_out_ready) begin
        check(skid_out_data === next_out, "skid order at full rate");
        next_out++;
        moved++;
      end
      @(negedge clk);
      if (pushed) begin
        next_in++;
        skid_in_data = next_in;
      end
    end
    idle_all();
    check(moved >= cycles - 2, $sformatf("skid moved %0d words in %0d cycles", moved, cycles));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
  end

  initial begin
    #(ClockPeriod * 200000);
    $fatal(1, "timeout");
  end

  initial begin
    // give the asynchronous reset an edge, which a two-state start may otherwise lack
    rst_n = 1'b1;
    idle_all();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    apply_reset(2);

    // no parity error before the first read, whatever the arrays hold
    repeat (2) begin
      @(negedge clk);
      for (int index = 0; index < SpCount; index++) begin
        check(sp_perr[index] === 1'b0, $sformatf("ram_sp %0d: perr after reset", index));
      end
      for (int index = 0; index < TpCount; index++) begin
        check(tp_perr[index] === 1'b0, $sformatf("ram_tp %0d: perr after reset", index));
      end
    end

    for (int index = 0; index < SpCount; index++) begin
      test_ram_sp(index, 4 * SpDepth[index] + 200);
    end
    test_ram_sp_parity();
    for (int index = 0; index < TpCount; index++) begin
      test_ram_tp(index, 4 * TpDepth[index] + 200);
    end
    test_ram_tp_parity();
    test_streams(3000, 1700);
    test_skid_rate(100);
    apply_pulse(1'b0);
    apply_pulse(1'b1);

    repeat (5) @(negedge clk);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED (%0d of %0d checks)", errors, checks);
      $fatal(1, "tb_common failed");
    end
    $finish;
  end

endmodule
