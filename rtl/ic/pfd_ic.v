module pfd_ic (
    clk,
    rst_n,
    sch_flush,
    sch_pass_valid,
    sch_pass_first,
    sch_pass_last,
    sch_pass_h,
    sch_pass_users,
    sch_pass_ants,
    sch_pass_r,
    sch_pass_vbar,
    sch_pass_fb,
    sch_pass_eh,
    sch_pass_s,
    sch_pass_sv,
    slv_out_valid,
    slv_out_pos,
    slv_out_x,
    slv_out_r,
    slv_q0_valid,
    slv_q0,
    ic_y_valid,
    ic_y_pos,
    ic_y_data,
    ic_sh_valid,
    ic_sh,
    ic_perr,
    sch_tz_valid,
    sch_tz_addr,
    sch_tz_user,
    sch_tz_z,
    sch_tz_vbar,
    sch_tz_q0,
    sch_tz_sh,
    sch_tz_last,
    ic_tz_valid,
    ic_tz_addr,
    ic_tz_user,
    ic_tz_data,
    ic_tz_last
);

  `include "pfd_defs.vh"

  localparam integer POS_W = PFD_LOG2N;
  localparam integer ADDR_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;
  localparam integer S_W = 4;
  localparam integer SV_W = 4;
  localparam integer SE_W = PFD_EH_W + 1;
  localparam integer E_BUS_W = PFD_NA * 2 * PFD_E_W;

  // one residual word per beat waits for its solver beat, beats are 2 cycles apart at least
  localparam integer DELAY_ADDR_W = $clog2(PFD_SLV_LATENCY / 2 + 1);
  localparam integer DELAY_DEPTH = 1 << DELAY_ADDR_W;
  localparam integer WORD_W = E_BUS_W + SE_W + PFD_NU + 2;

  input wire clk;
  input wire rst_n;
  input wire sch_flush;
  input wire sch_pass_valid;
  input wire sch_pass_first;
  input wire sch_pass_last;
  input wire [PFD_H_BUS_W-1:0] sch_pass_h;
  input wire [PFD_NU-1:0] sch_pass_users;
  input wire [PFD_NA-1:0] sch_pass_ants;
  input wire [PFD_R_BUS_W-1:0] sch_pass_r;
  input wire [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  input wire [PFD_NU-1:0] sch_pass_fb;
  input wire [PFD_EH_W-1:0] sch_pass_eh;
  input wire [S_W-1:0] sch_pass_s;
  input wire [PFD_NU*SV_W-1:0] sch_pass_sv;
  input wire slv_out_valid;
  input wire [POS_W-1:0] slv_out_pos;
  input wire [PFD_X_BUS_W-1:0] slv_out_x;
  input wire [PFD_NORM_W-1:0] slv_out_r;
  input wire slv_q0_valid;
  input wire [PFD_Q0_BUS_W-1:0] slv_q0;
  output wire ic_y_valid;
  output wire [POS_W-1:0] ic_y_pos;
  output wire [PFD_Y_BUS_W-1:0] ic_y_data;
  output wire ic_sh_valid;
  output wire [PFD_SH_BUS_W-1:0] ic_sh;
  output wire ic_perr;
  input wire sch_tz_valid;
  input wire [ADDR_W-1:0] sch_tz_addr;
  input wire [USER_W-1:0] sch_tz_user;
  input wire [PFD_PAIR_W-1:0] sch_tz_z;
  input wire [PFD_PAIR_W-1:0] sch_tz_vbar;
  input wire [PFD_GAIN_W-1:0] sch_tz_q0;
  input wire [PFD_SHIFT_W-1:0] sch_tz_sh;
  input wire sch_tz_last;
  output wire ic_tz_valid;
  output wire [ADDR_W-1:0] ic_tz_addr;
  output wire [USER_W-1:0] ic_tz_user;
  output wire [PFD_PAIR_W-1:0] ic_tz_data;
  output wire ic_tz_last;

  // local reset release, one copy per submodule instance
  localparam integer RST_RESID = 0;
  localparam integer RST_DELAY = 1;
  localparam integer RST_COMB = 2;
  localparam integer RST_BIAS = 3;
  localparam integer RST_UNIT = 4;
  localparam integer RST_FANOUT = 5;

  wire [RST_FANOUT-1:0] rst_local_n;
  wire rst_unit_n = rst_local_n[RST_UNIT];

  pfd_rst_local #(
      .FANOUT(RST_FANOUT)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(rst_local_n)
  );

  // flush copy
  reg flush_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sch_flush;
    end
  end

  // expected spectrum and residual
  wire resid_valid;
  wire resid_first;
  wire resid_last;
  wire [PFD_NU-1:0] resid_users;
  wire [SE_W-1:0] resid_shift;
  wire [E_BUS_W-1:0] resid_e;

  pfd_ic_resid u_resid (
      .clk           (clk),
      .rst_n         (rst_local_n[RST_RESID]),
      .flush         (flush_q),
      .sch_pass_valid(sch_pass_valid),
      .sch_pass_first(sch_pass_first),
      .sch_pass_last (sch_pass_last),
      .sch_pass_h    (sch_pass_h),
      .sch_pass_users(sch_pass_users),
      .sch_pass_ants (sch_pass_ants),
      .sch_pass_r    (sch_pass_r),
      .sch_pass_vbar (sch_pass_vbar),
      .sch_pass_fb   (sch_pass_fb),
      .sch_pass_eh   (sch_pass_eh),
      .sch_pass_s    (sch_pass_s),
      .sch_pass_sv   (sch_pass_sv),
      .resid_valid   (resid_valid),
      .resid_first   (resid_first),
      .resid_last    (resid_last),
      .resid_users   (resid_users),
      .resid_shift   (resid_shift),
      .resid_e       (resid_e)
  );

  // residual delay, written in pass order and read with each solver beat
  reg [DELAY_ADDR_W-1:0] write_ptr_q;
  reg [DELAY_ADDR_W-1:0] read_ptr_q;
  wire [WORD_W-1:0] delay_rdata;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      write_ptr_q <= {DELAY_ADDR_W{1'b0}};
      read_ptr_q  <= {DELAY_ADDR_W{1'b0}};
    end else if (flush_q) begin
      write_ptr_q <= {DELAY_ADDR_W{1'b0}};
      read_ptr_q  <= {DELAY_ADDR_W{1'b0}};
    end else begin
      if (resid_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (slv_out_valid) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  pfd_ram_tp #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH(WORD_W)
  ) u_delay (
      .clk    (clk),
      .rst_n  (rst_local_n[RST_DELAY]),
      .wr_en  (resid_valid),
      .wr_addr(write_ptr_q),
      .wr_data({resid_first, resid_last, resid_users, resid_shift, resid_e}),
      .rd_en  (slv_out_valid),
      .rd_addr(read_ptr_q),
      .rd_data(delay_rdata),
      .perr   (ic_perr)
  );

  // combiner, peaks and output shifts
  pfd_ic_comb u_comb (
      .clk          (clk),
      .rst_n        (rst_local_n[RST_COMB]),
      .flush        (flush_q),
      .slv_out_valid(slv_out_valid),
      .slv_out_pos  (slv_out_pos),
      .slv_out_x    (slv_out_x),
      .slv_out_r    (slv_out_r),
      .slv_q0_valid (slv_q0_valid),
      .slv_q0       (slv_q0),
      .resid_first  (delay_rdata[WORD_W-1]),
      .resid_last   (delay_rdata[WORD_W-2]),
      .resid_users  (delay_rdata[E_BUS_W+SE_W+:PFD_NU]),
      .resid_shift  (delay_rdata[E_BUS_W+:SE_W]),
      .resid_e      (delay_rdata[E_BUS_W-1:0]),
      .ic_y_valid   (ic_y_valid),
      .ic_y_pos     (ic_y_pos),
      .ic_y_data    (ic_y_data),
      .ic_sh_valid  (ic_sh_valid),
      .ic_sh        (ic_sh)
  );

  // bias on the time side
  pfd_ic_bias u_bias (
      .clk         (clk),
      .rst_n       (rst_local_n[RST_BIAS]),
      .flush       (flush_q),
      .sch_tz_valid(sch_tz_valid),
      .sch_tz_addr (sch_tz_addr),
      .sch_tz_user (sch_tz_user),
      .sch_tz_z    (sch_tz_z),
      .sch_tz_vbar (sch_tz_vbar),
      .sch_tz_q0   (sch_tz_q0),
      .sch_tz_sh   (sch_tz_sh),
      .sch_tz_last (sch_tz_last),
      .ic_tz_valid (ic_tz_valid),
      .ic_tz_addr  (ic_tz_addr),
      .ic_tz_user  (ic_tz_user),
      .ic_tz_data  (ic_tz_data),
      .ic_tz_last  (ic_tz_last)
  );

endmodule
