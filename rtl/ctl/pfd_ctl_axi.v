module pfd_ctl_axi (
    clk,
    rst_n,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awaddr,
    s_axi_awprot,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_araddr,
    s_axi_arprot,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rdata,
    s_axi_rresp,
    wr_exec,
    wr_addr,
    wr_data,
    wr_strb,
    wr_err,
    rd_addr,
    rd_data,
    rd_err
);

  `include "pfd_defs.vh"

  localparam integer ADDR_W = PFD_AXIL_ADDR_W;
  localparam integer DATA_W = PFD_AXIL_DATA_W;
  localparam integer STRB_W = DATA_W / 8;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst_n;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [ADDR_W-1:0] s_axi_awaddr;
  input wire [2:0] s_axi_awprot;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_W-1:0] s_axi_wdata;
  input wire [STRB_W-1:0] s_axi_wstrb;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [ADDR_W-1:0] s_axi_araddr;
  input wire [2:0] s_axi_arprot;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire wr_exec;
  output wire [ADDR_W-1:0] wr_addr;
  output wire [DATA_W-1:0] wr_data;
  output wire [STRB_W-1:0] wr_strb;
  input wire wr_err;
  output wire [ADDR_W-1:0] rd_addr;
  input wire [DATA_W-1:0] rd_data;
  input wire rd_err;

  reg               aw_held_q;
  reg  [ADDR_W-1:0] aw_addr_q;
  reg               w_held_q;
  reg  [DATA_W-1:0] w_data_q;
  reg  [STRB_W-1:0] w_strb_q;
  reg               b_valid_q;
  reg  [       1:0] b_resp_q;
  reg               ar_held_q;
  reg  [ADDR_W-1:0] ar_addr_q;
  reg               r_valid_q;
  reg  [       1:0] r_resp_q;
  reg  [DATA_W-1:0] r_data_q;
  reg               wr_exec_prev_q;
  reg               wr_exec_older_q;
  reg               open_q;

  wire              unused_prot = ^{s_axi_awprot, s_axi_arprot};

  // ready from the second cycle after reset, and only while nothing of the same direction is
  // outstanding. A held read also holds off the next write address, because writes at full rate
  // would otherwise fill every cycle in which the read may execute.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign s_axi_awready = open_q && !aw_held_q && !b_valid_q && !ar_held_q;
  assign s_axi_wready  = open_q && !w_held_q && !b_valid_q;
  assign s_axi_arready = open_q && !ar_held_q && !r_valid_q;

  wire aw_take = s_axi_awvalid && s_axi_awready;
  wire w_take = s_axi_wvalid && s_axi_wready;
  wire ar_take = s_axi_arvalid && s_axi_arready;

  // a read waits out the cycle of a write and the two after it, so that the registered pulses of
  // that write have reached the other units and a trellis entry written in pfd_dec its read register
  assign wr_exec = aw_held_q && w_held_q;
  wire rd_exec = ar_held_q && !wr_exec && !wr_exec_prev_q && !wr_exec_older_q;

  // write address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (wr_exec) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (wr_exec) begin
        w_held_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= s_axi_awaddr;
    end
    if (w_take) begin
      w_data_q <= s_axi_wdata;
      w_strb_q <= s_axi_wstrb;
    end
  end

  // write response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q       <= 1'b0;
      b_resp_q        <= RESP_OKAY;
      wr_exec_prev_q  <= 1'b0;
      wr_exec_older_q <= 1'b0;
    end else begin
      wr_exec_prev_q  <= wr_exec;
      wr_exec_older_q <= wr_exec_prev_q;
      if (wr_exec) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_err ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axi_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // read address and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
      r_data_q  <= {DATA_W{1'b0}};
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
      end else if (rd_exec) begin
        ar_held_q <= 1'b0;
      end
      if (rd_exec) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= rd_err ? RESP_SLVERR : RESP_OKAY;
        r_data_q  <= rd_err ? {DATA_W{1'b0}} : rd_data;
      end else if (s_axi_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_addr_q <= s_axi_araddr;
    end
  end

  assign wr_addr      = aw_addr_q;
  assign wr_data      = w_data_q;
  assign wr_strb      = w_strb_q;
  assign rd_addr      = ar_addr_q;
  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bresp  = b_resp_q;
  assign s_axi_rvalid = r_valid_q;
  assign s_axi_rresp  = r_resp_q;
  assign s_axi_rdata  = r_data_q;

endmodule
