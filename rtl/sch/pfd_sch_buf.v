module pfd_sch_buf (
    clk,
    rst_n,
    clear,
    fwd_push,
    fwd_push_stream,
    fft_fwd_valid,
    fft_fwd_addr,
    fft_fwd_data,
    fft_fwd_last,
    r_complete,
    pass_start,
    pass_users,
    pass_ants,
    pass_fb,
    pass_eslot,
    pass_busy,
    est_rd_en,
    est_rd_slot,
    est_rd_addr,
    est_rd_h,
    sch_pass_valid,
    sch_pass_pos,
    sch_pass_first,
    sch_pass_last,
    sch_pass_h,
    sch_pass_r,
    sch_pass_vbar,
    ic_y_valid,
    ic_y_pos,
    ic_y_data,
    inv_stream_user,
    inv_hold,
    inv_hold_release,
    inv_read_start,
    inv_read_user,
    inv_read_busy,
    inv_last_ok,
    sh_bus,
    q0_bus,
    fb,
    sch_inv_valid,
    sch_inv_data,
    sch_inv_last,
    sch_inv_sh,
    fft_inv_valid,
    fft_inv_addr,
    fft_inv_data,
    fft_inv_last,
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

  localparam integer POS_W = PFD_LOG2N;
  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;
  localparam integer STREAM_W = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire fwd_push;
  input wire [STREAM_W-1:0] fwd_push_stream;
  input wire fft_fwd_valid;
  input wire [BEAT_W-1:0] fft_fwd_addr;
  input wire [PFD_PAIR_W-1:0] fft_fwd_data;
  input wire fft_fwd_last;
  output wire [PFD_NA-1:0] r_complete;
  input wire pass_start;
  input wire [PFD_NU-1:0] pass_users;
  input wire [PFD_NA-1:0] pass_ants;
  input wire [PFD_NU-1:0] pass_fb;
  input wire pass_eslot;
  output wire pass_busy;
  output wire est_rd_en;
  output wire est_rd_slot;
  output wire [POS_W-1:0] est_rd_addr;
  input wire [PFD_H_BUS_W-1:0] est_rd_h;
  output wire sch_pass_valid;
  output wire [POS_W-1:0] sch_pass_pos;
  output wire sch_pass_first;
  output wire sch_pass_last;
  output wire [PFD_H_BUS_W-1:0] sch_pass_h;
  output wire [PFD_R_BUS_W-1:0] sch_pass_r;
  output wire [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  input wire ic_y_valid;
  input wire [POS_W-1:0] ic_y_pos;
  input wire [PFD_Y_BUS_W-1:0] ic_y_data;
  input wire [USER_W-1:0] inv_stream_user;
  output wire inv_hold;
  input wire inv_hold_release;
  input wire inv_read_start;
  input wire [USER_W-1:0] inv_read_user;
  output wire inv_read_busy;
  output wire inv_last_ok;
  input wire [PFD_SH_BUS_W-1:0] sh_bus;
  input wire [PFD_Q0_BUS_W-1:0] q0_bus;
  input wire [PFD_NU-1:0] fb;
  output wire sch_inv_valid;
  output wire [PFD_YPAIR_W-1:0] sch_inv_data;
  output wire sch_inv_last;
  output wire [PFD_SHIFT_W-1:0] sch_inv_sh;
  input wire fft_inv_valid;
  input wire [BEAT_W-1:0] fft_inv_addr;
  input wire [PFD_PAIR_W-1:0] fft_inv_data;
  input wire fft_inv_last;
  output wire sch_tz_valid;
  output wire [BEAT_W-1:0] sch_tz_addr;
  output wire [USER_W-1:0] sch_tz_user;
  output wire [PFD_PAIR_W-1:0] sch_tz_z;
  output wire [PFD_PAIR_W-1:0] sch_tz_vbar;
  output wire [PFD_GAIN_W-1:0] sch_tz_q0;
  output wire [PFD_SHIFT_W-1:0] sch_tz_sh;
  output wire sch_tz_last;
  input wire ilv_gather_valid;
  input wire [BEAT_W-1:0] ilv_gather_addr;
  input wire [PFD_PAIR_W-1:0] ilv_gather_data;
  input wire [USER_W-1:0] gather_user;
  output wire perr;

  wire [USER_W-1:0] out_user;
  wire spectra_perr;
  wire y_perr;
  wire soft_perr;

  // R and Vbar, written by the forward engine and read by the pass
  pfd_sch_spectra u_spectra (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .fwd_push       (fwd_push),
      .fwd_push_stream(fwd_push_stream),
      .fft_fwd_valid  (fft_fwd_valid),
      .fft_fwd_addr   (fft_fwd_addr),
      .fft_fwd_data   (fft_fwd_data),
      .fft_fwd_last   (fft_fwd_last),
      .r_complete     (r_complete),
      .pass_start     (pass_start),
      .pass_users     (pass_users),
      .pass_ants      (pass_ants),
      .pass_fb        (pass_fb),
      .pass_eslot     (pass_eslot),
      .pass_busy      (pass_busy),
      .est_rd_en      (est_rd_en),
      .est_rd_slot    (est_rd_slot),
      .est_rd_addr    (est_rd_addr),
      .est_rd_h       (est_rd_h),
      .sch_pass_valid (sch_pass_valid),
      .sch_pass_pos   (sch_pass_pos),
      .sch_pass_first (sch_pass_first),
      .sch_pass_last  (sch_pass_last),
      .sch_pass_h     (sch_pass_h),
      .sch_pass_r     (sch_pass_r),
      .sch_pass_vbar  (sch_pass_vbar),
      .perr           (spectra_perr)
  );

  // Y, written by the combiner and read into the inverse engine
  pfd_sch_ybuf u_ybuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .ic_y_valid      (ic_y_valid),
      .ic_y_pos        (ic_y_pos),
      .ic_y_data       (ic_y_data),
      .inv_stream_user (inv_stream_user),
      .inv_hold        (inv_hold),
      .inv_hold_release(inv_hold_release),
      .inv_read_start  (inv_read_start),
      .inv_read_user   (inv_read_user),
      .inv_read_busy   (inv_read_busy),
      .inv_last_ok     (inv_last_ok),
      .sh_bus          (sh_bus),
      .sch_inv_valid   (sch_inv_valid),
      .sch_inv_data    (sch_inv_data),
      .sch_inv_last    (sch_inv_last),
      .sch_inv_sh      (sch_inv_sh),
      .fft_inv_valid   (fft_inv_valid),
      .fft_inv_addr    (fft_inv_addr),
      .fft_inv_last    (fft_inv_last),
      .out_user        (out_user),
      .perr            (y_perr)
  );

  // time-domain soft symbols, written by the gather and read by the time pass
  pfd_sch_soft u_soft (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .q0_bus          (q0_bus),
      .sh_bus          (sh_bus),
      .fb              (fb),
      .fft_inv_valid   (fft_inv_valid),
      .fft_inv_addr    (fft_inv_addr),
      .fft_inv_data    (fft_inv_data),
      .fft_inv_last    (fft_inv_last),
      .out_user        (out_user),
      .sch_tz_valid    (sch_tz_valid),
      .sch_tz_addr     (sch_tz_addr),
      .sch_tz_user     (sch_tz_user),
      .sch_tz_z        (sch_tz_z),
      .sch_tz_vbar     (sch_tz_vbar),
      .sch_tz_q0       (sch_tz_q0),
      .sch_tz_sh       (sch_tz_sh),
      .sch_tz_last     (sch_tz_last),
      .ilv_gather_valid(ilv_gather_valid),
      .ilv_gather_addr (ilv_gather_addr),
      .ilv_gather_data (ilv_gather_data),
      .gather_user     (gather_user),
      .perr            (soft_perr)
  );

  assign perr = spectra_perr || y_perr || soft_perr;

endmodule
