module tb_gate_xstart;

  localparam int Controls = 13;
  localparam int Readies = 8;
  localparam int ResetCycles = 8;
  localparam int ReadyAfterEdges = 5;
  localparam int QuietCycles = 200;
  localparam int AccessLimit = 100;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [31:0] IdValue = 32'h5046_4445;
  localparam logic [1:0] RespOkay = 2'd0;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ports of the block
  logic s_axi_awvalid = 1'b0;
  wire s_axi_awready;
  logic [11:0] s_axi_awaddr = 12'd0;
  logic s_axi_wvalid = 1'b0;
  wire s_axi_wready;
  logic [31:0] s_axi_wdata = 32'd0;
  logic [3:0] s_axi_wstrb = 4'd0;
  wire s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  wire [1:0] s_axi_bresp;
  logic s_axi_arvalid = 1'b0;
  wire s_axi_arready;
  logic [11:0] s_axi_araddr = 12'd0;
  wire s_axi_rvalid;
  logic s_axi_rready = 1'b0;
  wire [31:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire ant0_ready;
  wire ant1_ready;
  wire ant2_ready;
  wire ant3_ready;
  wire est_ready;
  wire m_axis_bits_tvalid;
  wire [31:0] m_axis_bits_tdata;
  wire m_axis_bits_tlast;
  wire m_axis_status_tvalid;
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
      .s_axis_ant0_tvalid  (1'b0),
      .s_axis_ant0_tready  (ant0_ready),
      .s_axis_ant0_tdata   (32'd0),
      .s_axis_ant0_tuser   (25'd0),
      .s_axis_ant0_tlast   (1'b0),
      .s_axis_ant1_tvalid  (1'b0),
      .s_axis_ant1_tready  (ant1_ready),
      .s_axis_ant1_tdata   (32'd0),
      .s_axis_ant1_tuser   (25'd0),
      .s_axis_ant1_tlast   (1'b0),
      .s_axis_ant2_tvalid  (1'b0),
      .s_axis_ant2_tready  (ant2_ready),
      .s_axis_ant2_tdata   (32'd0),
      .s_axis_ant2_tuser   (25'd0),
      .s_axis_ant2_tlast   (1'b0),
      .s_axis_ant3_tvalid  (1'b0),
      .s_axis_ant3_tready  (ant3_ready),
      .s_axis_ant3_tdata   (32'd0),
      .s_axis_ant3_tuser   (25'd0),
      .s_axis_ant3_tlast   (1'b0),
      .s_axis_est_tvalid   (1'b0),
      .s_axis_est_tready   (est_ready),
      .s_axis_est_tdata    (24'd0),
      .s_axis_est_tuser    (25'd0),
      .s_axis_est_tlast    (1'b0),
      .m_axis_bits_tvalid  (m_axis_bits_tvalid),
      .m_axis_bits_tready  (1'b1),
      .m_axis_bits_tdata   (m_axis_bits_tdata),
      .m_axis_bits_tlast   (m_axis_bits_tlast),
      .m_axis_status_tvalid(m_axis_status_tvalid),
      .m_axis_status_tready(1'b1),
      .m_axis_status_tdata (m_axis_status_tdata),
      .m_axis_status_tlast (m_axis_status_tlast),
      .irq                 (irq)
  );

  // control outputs, the ready outputs first
  wire [Controls-1:0] controls = {
    irq,
    m_axis_status_tvalid,
    m_axis_bits_tvalid,
    s_axi_rvalid,
    s_axi_bvalid,
    est_ready,
    ant3_ready,
    ant2_ready,
    ant1_ready,
    ant0_ready,
    s_axi_arready,
    s_axi_wready,
    s_axi_awready
  };

  function automatic string control_name(input int index);
    case (index)
      0: return "s_axi_awready";
      1: return "s_axi_wready";
      2: return "s_axi_arready";
      3: return "s_axis_ant0_tready";
      4: return "s_axis_ant1_tready";
      5: return "s_axis_ant2_tready";
      6: return "s_axis_ant3_tready";
      7: return "s_axis_est_tready";
      8: return "s_axi_bvalid";
      9: return "s_axi_rvalid";
      10: return "m_axis_bits_tvalid";
      11: return "m_axis_status_tvalid";
      default: return "irq";
    endcase
  endfunction

  // results
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR %0d: %s", cycle, what);
    end
  endtask

  function automatic string listed(input logic [Controls-1:0] mask);
    string names = "";
    for (int index = 0; index < Controls; index++) begin
      if (mask[index]) names = {names, " ", control_name(index)};
    end
    return names;
  endfunction

  // Every control output must be 0 or 1 after each rising edge, from the first edge in reset on.
  // They are sampled at the falling edge, when the zero-delay netlist has settled.
  bit watching = 1'b0;
  bit edge_in_reset = 1'b0;
  int edges_in_reset = 0;
  int edges_after_release = 0;
  int unknown_cycles = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      watching = 1'b1;
      edge_in_reset = 1'b1;
      edges_in_reset++;
    end else if (watching) begin
      edge_in_reset = 1'b0;
      edges_after_release++;
    end
  end

  always @(negedge clk) begin
    logic [Controls-1:0] unknown;
    if (watching) begin
      for (int index = 0; index < Controls; index++) unknown[index] = $isunknown(controls[index]);
      check(unknown == '0, $sformatf("unknown after rising edge %0d %s:%s",
                                     edge_in_reset ? edges_in_reset : edges_after_release,
                                     edge_in_reset ? "in reset" : "of the release", listed(unknown)));
      if (unknown != '0) unknown_cycles++;
    end
  end

  // AXI4-Lite accesses, driven and sampled at the falling edge
  task automatic axil_write(input logic [11:0] address, input logic [31:0] data);
    int waited = 0;
    s_axi_awaddr = address;
    s_axi_awvalid = 1'b1;
    s_axi_wdata = data;
    s_axi_wstrb = 4'hf;
    s_axi_wvalid = 1'b1;
    s_axi_bready = 1'b1;
    while ((s_axi_awvalid || s_axi_wvalid) && waited < AccessLimit) begin
      bit address_taken = s_axi_awvalid && s_axi_awready === 1'b1;
      bit data_taken = s_axi_wvalid && s_axi_wready === 1'b1;
      @(negedge clk);
      waited++;
      if (address_taken) s_axi_awvalid = 1'b0;
      if (data_taken) s_axi_wvalid = 1'b0;
    end
    while (s_axi_bvalid !== 1'b1 && waited < AccessLimit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < AccessLimit && s_axi_bresp === RespOkay, $sformatf(
          "write of %03h: answered after %0d cycles with response %b", address, waited, s_axi_bresp));
    @(negedge clk);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] address, output logic [31:0] data);
    int waited = 0;
    s_axi_araddr = address;
    s_axi_arvalid = 1'b1;
    s_axi_rready = 1'b1;
    while (s_axi_arready !== 1'b1 && waited < AccessLimit) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    while (s_axi_rvalid !== 1'b1 && waited < AccessLimit) begin
      @(negedge clk);
      waited++;
    end
    data = s_axi_rdata;
    check(waited < AccessLimit && s_axi_rresp === RespOkay, $sformatf(
          "read of %03h: answered after %0d cycles with response %b", address, waited, s_axi_rresp));
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  // outputs under the mask that differ from the expected value, X and Z included
  task automatic expect_controls(input logic [Controls-1:0] expected, input logic [Controls-1:0] mask,
                                 input string what);
    logic [Controls-1:0] wrong;
    for (int index = 0; index < Controls; index++) begin
      wrong[index] = mask[index] && controls[index] !== expected[index];
    end
    check(wrong == '0, {what, ", wrong:", listed(wrong)});
  endtask

  localparam logic [Controls-1:0] ReadyMask = {{(Controls - Readies) {1'b0}}, {Readies{1'b1}}};
  localparam logic [Controls-1:0] AllMask = '1;

  initial begin
    logic [31:0] data;
    int ready_edge;

    // every flop and macro starts unknown; the reset edge comes at 1 ns, before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    check(edges_in_reset == ResetCycles, $sformatf("%0d rising edges in reset", edges_in_reset));
    expect_controls('0, AllMask, "at the end of reset");

    // released at a falling edge
    rst_n = 1'b1;
    ready_edge = -1;
    for (int edge_count = 1; edge_count <= ReadyAfterEdges + 1; edge_count++) begin
      @(negedge clk);
      if (ready_edge < 0 && (controls & ReadyMask) === ReadyMask) ready_edge = edge_count;
      expect_controls(edge_count >= ReadyAfterEdges ? ReadyMask : '0, AllMask,
                      $sformatf("after rising edge %0d of the release", edge_count));
    end
    $display("%0d: every ready output high after rising edge %0d of the release, expected %0d",
             cycle, ready_edge, ReadyAfterEdges);

    // no valid output and no interrupt without a request
    repeat (QuietCycles) begin
      @(negedge clk);
      expect_controls('0, ~ReadyMask, "idle");
    end

    // the register port answers from the unknown start
    axil_read(AddrId, data);
    check(data === IdValue, $sformatf("ID reads %h, expected %h", data, IdValue));
    axil_write(AddrCtrl, 32'd1);
    axil_read(AddrCtrl, data);
    check(data === 32'd1, $sformatf("CTRL reads %h after a write of 1", data));
    axil_read(AddrIrqEnable, data);
    check(data === 32'd0, $sformatf("IRQ_ENABLE reads %h after reset, expected 0", data));
    repeat (QuietCycles) @(negedge clk);

    $display("%0d: %0d rising edges in reset, %0d after the release, %0d cycles with an unknown control output",
             cycle, edges_in_reset, edges_after_release, unknown_cycles);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED tb_gate_xstart: %0d checks, %0d cycles", checks, cycle);
    end else begin
      $display("TEST FAILED tb_gate_xstart: %0d errors", errors);
      $fatal(1, "tb_gate_xstart failed");
    end
    $finish;
  end

endmodule
