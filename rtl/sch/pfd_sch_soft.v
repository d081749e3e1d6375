module pfd_sch_soft (
    clk,
    rst_n,
    clear,
    q0_bus,
    sh_bus,
    fb,
    fft_inv_valid,
    fft_inv_addr,
    fft_inv_data,
    fft_inv_last,
    out_user,
    sch_tz_valid,
    sch_tz_addr,
    sch_tz_user,
    sch_tz_z,
    sch_tz_vbar,
    sch_tz_q0,
    sch_tz_sh,
    sch_tz_last,
    ilv_gather_valid,
    ilv_gather_addr,
    ilv_gather_data,
    gather_user,
    perr
);

  `include "pfd_defs.vh"

  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [PFD_Q0_BUS_W-1:0] q0_bus;
  input wire [PFD_SH_BUS_W-1:0] sh_bus;
  input wire [PFD_NU-1:0] fb;
  input wire fft_inv_valid;
  input wire [BEAT_W-1:0] fft_inv_addr;
  input wire [PFD_PAIR_W-1:0] fft_inv_data;
  input wire fft_inv_last;
  input wire [USER_W-1:0] out_user;
  output reg sch_tz_valid;
  output reg [BEAT_W-1:0] sch_tz_addr;
  output reg [USER_W-1:0] sch_tz_user;
  output reg [PFD_PAIR_W-1:0] sch_tz_z;
  output reg [PFD_PAIR_W-1:0] sch_tz_vbar;
  output reg [PFD_GAIN_W-1:0] sch_tz_q0;
  output reg [PFD_SHIFT_W-1:0] sch_tz_sh;
  output reg sch_tz_last;
  input wire ilv_gather_valid;
  input wire [BEAT_W-1:0] ilv_gather_addr;
  input wire [PFD_PAIR_W-1:0] ilv_gather_data;
  input wire [USER_W-1:0] gather_user;
  output wire perr;

  genvar index;

  // time pass: previous soft symbols read beside each inverse output beat
  reg tz_s1;
  reg tz_read_s1;
  reg tz_last_s1;
  reg [BEAT_W-1:0] tz_addr_s1;
  reg [USER_W-1:0] tz_user_s1;
  reg [PFD_PAIR_W-1:0] tz_z_s1;
  reg [PFD_PAIR_W-1:0] gather_even_q;

  wire tz_read = fft_inv_valid && fb[out_user];
  wire gather_write = ilv_gather_valid && ilv_gather_addr[0];
  wire [2*PFD_PAIR_W-1:0] soft_rdata[0:PFD_NU-1];
  wire [PFD_NU-1:0] soft_perr;

  generate
    for (index = 0; index < PFD_NU; index = index + 1) begin : g_soft
      localparam [USER_W-1:0] USER_ID = index;
      wire soft_write = gather_write && (gather_user == USER_ID);
      wire soft_read = tz_read && (out_user == USER_ID);

      pfd_ram_sp #(
          .DEPTH(PFD_N / 4),
          .WIDTH(2 * PFD_PAIR_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (soft_write || soft_read),
          .we   (soft_write),
          .addr (soft_write ? ilv_gather_addr[BEAT_W-1:1] : fft_inv_addr[BEAT_W-1:1]),
          .wdata({ilv_gather_data, gather_even_q}),
          .rdata(soft_rdata[index]),
          .perr (soft_perr[index])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (ilv_gather_valid && !ilv_gather_addr[0]) begin
      gather_even_q <= ilv_gather_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tz_s1      <= 1'b0;
      tz_read_s1 <= 1'b0;
      tz_last_s1 <= 1'b0;
      tz_addr_s1 <= {BEAT_W{1'b0}};
      tz_user_s1 <= {USER_W{1'b0}};
    end else begin
      tz_s1      <= fft_inv_valid && !clear;
      tz_read_s1 <= tz_read && !clear;
      tz_last_s1 <= fft_inv_valid && fft_inv_last && !clear;
      if (fft_inv_valid) begin
        tz_addr_s1 <= fft_inv_addr;
        tz_user_s1 <= out_user;
      end
    end
  end

  always @(posedge clk) begin
    if (fft_inv_valid) begin
      tz_z_s1 <= fft_inv_data;
    end
  end

  wire [2*PFD_PAIR_W-1:0] soft_word = soft_rdata[tz_user_s1];
  wire [PFD_PAIR_W-1:0] soft_pair = tz_addr_s1[0] ? soft_word[2*PFD_PAIR_W-1:PFD_PAIR_W] :
      soft_word[PFD_PAIR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_tz_valid <= 1'b0;
      sch_tz_last  <= 1'b0;
      sch_tz_addr  <= {BEAT_W{1'b0}};
      sch_tz_user  <= {USER_W{1'b0}};
    end else begin
      sch_tz_valid <= tz_s1 && !clear;
      sch_tz_last  <= tz_last_s1 && !clear;
      if (tz_s1) begin
        sch_tz_addr <= tz_addr_s1;
        sch_tz_user <= tz_user_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (tz_s1) begin
      sch_tz_z    <= tz_z_s1;
      sch_tz_vbar <= tz_read_s1 ? soft_pair : {PFD_PAIR_W{1'b0}};
      sch_tz_q0   <= q0_bus[tz_user_s1*PFD_GAIN_W+:PFD_GAIN_W];
      sch_tz_sh   <= sh_bus[tz_user_s1*PFD_SHIFT_W+:PFD_SHIFT_W];
    end
  end

  assign perr = |soft_perr;

endmodule
