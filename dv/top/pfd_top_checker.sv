module pfd_top_stream_checker #(
    parameter int    WIDTH = 32,
    parameter string NAME  = "stream"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  known_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, ready}))
  else $error("%s: valid or ready unknown", NAME);

  known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(payload))
  else $error("%s: payload unknown while valid", NAME);

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%s: valid dropped before ready", NAME);

  payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("%s: payload changed while stalled", NAME);

endmodule

module pfd_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [11:0] s_axi_awaddr,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [31:0] s_axi_wdata,
    input logic [ 3:0] s_axi_wstrb,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [11:0] s_axi_araddr,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic [31:0] s_axi_rdata,
    input logic [ 1:0] s_axi_rresp,
    input logic        s_axis_ant0_tvalid,
    input logic        s_axis_ant0_tready,
    input logic [31:0] s_axis_ant0_tdata,
    input logic [24:0] s_axis_ant0_tuser,
    input logic        s_axis_ant0_tlast,
    input logic        s_axis_ant1_tvalid,
    input logic        s_axis_ant1_tready,
    input logic [31:0] s_axis_ant1_tdata,
    input logic [24:0] s_axis_ant1_tuser,
    input logic        s_axis_ant1_tlast,
    input logic        s_axis_ant2_tvalid,
    input logic        s_axis_ant2_tready,
    input logic [31:0] s_axis_ant2_tdata,
    input logic [24:0] s_axis_ant2_tuser,
    input logic        s_axis_ant2_tlast,
    input logic        s_axis_ant3_tvalid,
    input logic        s_axis_ant3_tready,
    input logic [31:0] s_axis_ant3_tdata,
    input logic [24:0] s_axis_ant3_tuser,
    input logic        s_axis_ant3_tlast,
    input logic        s_axis_est_tvalid,
    input logic        s_axis_est_tready,
    input logic [23:0] s_axis_est_tdata,
    input logic [24:0] s_axis_est_tuser,
    input logic        s_axis_est_tlast,
    input logic        m_axis_bits_tvalid,
    input logic        m_axis_bits_tready,
    input logic [31:0] m_axis_bits_tdata,
    input logic        m_axis_bits_tlast,
    input logic        m_axis_status_tvalid,
    input logic        m_axis_status_tready,
    input logic [31:0] m_axis_status_tdata,
    input logic        m_axis_status_tlast,
    input logic        irq
);

  // A register of the block that starts at a random value is cleared only at the first clock edge
  // when the internal reset starts low and so shows no falling edge, so that edge is not checked.
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  // rising edges since the release of reset, saturating at the first edge that may transfer
  localparam logic [2:0] QuietEdges = 3'd5;

  logic [2:0] edges_after_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_after_release <= 3'd0;
    end else if (edges_after_release != QuietEdges) begin
      edges_after_release <= edges_after_release + 3'd1;
    end
  end

  wire [7:0] readies = {
    s_axi_awready,
    s_axi_wready,
    s_axi_arready,
    s_axis_ant0_tready,
    s_axis_ant1_tready,
    s_axis_ant2_tready,
    s_axis_ant3_tready,
    s_axis_est_tready
  };
  wire [4:0] valids = {s_axi_bvalid, s_axi_rvalid, m_axis_bits_tvalid, m_axis_status_tvalid, irq};
  wire any_ready = |readies;

  // readies: aw w ar ant0 ant1 ant2 ant3 est; valids: b r bits status irq
  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> readies === 8'd0 && valids === 5'd0)
  else
    $error(
        "pfd_top: in reset, readies (aw w ar ant0..3 est) %b, valids (b r bits status irq) %b",
        $sampled(
            readies
        ),
        $sampled(
            valids
        )
    );

  // two synchronizer flops and two local stages in every unit, so the first transfer completes on
  // the sixth rising edge
  no_transfer_before_sixth_edge :
  assert property (@(posedge clk) clocked && rst_n && edges_after_release < QuietEdges |-> !any_ready)
  else
    $error(
        "pfd_top: a ready output is high on rising edge %0d after reset",
        $sampled(
            edges_after_release
        ) + 1
    );

  known_irq :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("pfd_top: irq unknown");

  // status records are four words
  logic [1:0] status_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_word <= 2'd0;
    end else if (m_axis_status_tvalid && m_axis_status_tready) begin
      status_word <= status_word + 2'd1;
    end
  end

  status_last_on_fourth_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_status_tvalid |-> m_axis_status_tlast == (status_word == 2'd3))
  else
    $error(
        "pfd_top: status tlast %0d on word %0d",
        $sampled(
            m_axis_status_tlast
        ),
        $sampled(
            status_word
        )
    );

  // handshakes
  pfd_top_stream_checker #(
      .WIDTH(12),
      .NAME ("s_axi aw")
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_awvalid),
      .ready  (s_axi_awready),
      .payload(s_axi_awaddr)
  );

  pfd_top_stream_checker #(
      .WIDTH(36),
      .NAME ("s_axi w")
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_wvalid),
      .ready  (s_axi_wready),
      .payload({s_axi_wstrb, s_axi_wdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(2),
      .NAME ("s_axi b")
  ) u_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_bvalid),
      .ready  (s_axi_bready),
      .payload(s_axi_bresp)
  );

  pfd_top_stream_checker #(
      .WIDTH(12),
      .NAME ("s_axi ar")
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_arvalid),
      .ready  (s_axi_arready),
      .payload(s_axi_araddr)
  );

  pfd_top_stream_checker #(
      .WIDTH(34),
      .NAME ("s_axi r")
  ) u_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axi_rvalid),
      .ready  (s_axi_rready),
      .payload({s_axi_rresp, s_axi_rdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(58),
      .NAME ("s_axis_ant0")
  ) u_ant0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axis_ant0_tvalid),
      .ready  (s_axis_ant0_tready),
      .payload({s_axis_ant0_tlast, s_axis_ant0_tuser, s_axis_ant0_tdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(58),
      .NAME ("s_axis_ant1")
  ) u_ant1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axis_ant1_tvalid),
      .ready  (s_axis_ant1_tready),
      .payload({s_axis_ant1_tlast, s_axis_ant1_tuser, s_axis_ant1_tdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(58),
      .NAME ("s_axis_ant2")
  ) u_ant2 (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axis_ant2_tvalid),
      .ready  (s_axis_ant2_tready),
      .payload({s_axis_ant2_tlast, s_axis_ant2_tuser, s_axis_ant2_tdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(58),
      .NAME ("s_axis_ant3")
  ) u_ant3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axis_ant3_tvalid),
      .ready  (s_axis_ant3_tready),
      .payload({s_axis_ant3_tlast, s_axis_ant3_tuser, s_axis_ant3_tdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(50),
      .NAME ("s_axis_est")
  ) u_est (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axis_est_tvalid),
      .ready  (s_axis_est_tready),
      .payload({s_axis_est_tlast, s_axis_est_tuser, s_axis_est_tdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(33),
      .NAME ("m_axis_bits")
  ) u_bits (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axis_bits_tvalid),
      .ready  (m_axis_bits_tready),
      .payload({m_axis_bits_tlast, m_axis_bits_tdata})
  );

  pfd_top_stream_checker #(
      .WIDTH(33),
      .NAME ("m_axis_status")
  ) u_status (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axis_status_tvalid),
      .ready  (m_axis_status_tready),
      .payload({m_axis_status_tlast, m_axis_status_tdata})
  );

endmodule

bind pfd_top pfd_top_checker u_top_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axi_awvalid       (s_axi_awvalid),
    .s_axi_awready       (s_axi_awready),
    .s_axi_awaddr        (s_axi_awaddr),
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
    .s_axi_rvalid        (s_axi_rvalid),
    .s_axi_rready        (s_axi_rready),
    .s_axi_rdata         (s_axi_rdata),
    .s_axi_rresp         (s_axi_rresp),
    .s_axis_ant0_tvalid  (s_axis_ant0_tvalid),
    .s_axis_ant0_tready  (s_axis_ant0_tready),
    .s_axis_ant0_tdata   (s_axis_ant0_tdata),
    .s_axis_ant0_tuser   (s_axis_ant0_tuser),
    .s_axis_ant0_tlast   (s_axis_ant0_tlast),
    .s_axis_ant1_tvalid  (s_axis_ant1_tvalid),
    .s_axis_ant1_tready  (s_axis_ant1_tready),
    .s_axis_ant1_tdata   (s_axis_ant1_tdata),
    .s_axis_ant1_tuser   (s_axis_ant1_tuser),
    .s_axis_ant1_tlast   (s_axis_ant1_tlast),
    .s_axis_ant2_tvalid  (s_axis_ant2_tvalid),
    .s_axis_ant2_tready  (s_axis_ant2_tready),
    .s_axis_ant2_tdata   (s_axis_ant2_tdata),
    .s_axis_ant2_tuser   (s_axis_ant2_tuser),
    .s_axis_ant2_tlast   (s_axis_ant2_tlast),
    .s_axis_ant3_tvalid  (s_axis_ant3_tvalid),
    .s_axis_ant3_tready  (s_axis_ant3_tready),
    .s_axis_ant3_tdata   (s_axis_ant3_tdata),
    .s_axis_ant3_tuser   (s_axis_ant3_tuser),
    .s_axis_ant3_tlast   (s_axis_ant3_tlast),
    .s_axis_est_tvalid   (s_axis_est_tvalid),
    .s_axis_est_tready   (s_axis_est_tready),
    .s_axis_est_tdata    (s_axis_est_tdata),
    .s_axis_est_tuser    (s_axis_est_tuser),
    .s_axis_est_tlast    (s_axis_est_tlast),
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
