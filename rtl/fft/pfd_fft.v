module pfd_fft (
    clk,
    rst_n,
    sch_flush,
    s_axis_ant0_tvalid,
    s_axis_ant0_tready,
    s_axis_ant0_tdata,
    s_axis_ant0_tuser,
    s_axis_ant0_tlast,
    s_axis_ant1_tvalid,
    s_axis_ant1_tready,
    s_axis_ant1_tdata,
    s_axis_ant1_tuser,
    s_axis_ant1_tlast,
    s_axis_ant2_tvalid,
    s_axis_ant2_tready,
    s_axis_ant2_tdata,
    s_axis_ant2_tuser,
    s_axis_ant2_tlast,
    s_axis_ant3_tvalid,
    s_axis_ant3_tready,
    s_axis_ant3_tdata,
    s_axis_ant3_tuser,
    s_axis_ant3_tlast,
    ctl_enable,
    sch_job_waiting,
    sch_bind_valid,
    sch_bind_slot,
    sch_bind_block,
    sch_bind_mask,
    sch_bind_prefix,
    fft_rx_done,
    fft_rx_slot,
    fft_rx_code,
    fft_rx_shift,
    fft_rx_age,
    fft_rx_captured,
    fft_rx_beat,
    sch_rx_stop,
    sch_rx_stop_slot,
    sch_fwd_start,
    sch_fwd_src,
    sch_fwd_slot,
    sch_fwd_ant,
    sch_fwd_shift,
    fft_fwd_idle,
    ilv_gather_valid,
    ilv_gather_data,
    fft_fwd_valid,
    fft_fwd_addr,
    fft_fwd_data,
    fft_fwd_last,
    sch_slot_release,
    sch_slot_release_slot,
    sch_inv_valid,
    sch_inv_data,
    sch_inv_last,
    sch_inv_sh,
    fft_inv_valid,
    fft_inv_addr,
    fft_inv_data,
    fft_inv_last,
    fft_inv_sat,
    fft_perr
);

  `include "pfd_defs.vh"

  localparam integer PORTS = PFD_NA;
  localparam integer SAMPLE_W = 2 * PFD_SAMPLE_W;
  localparam integer PREFIX_W = 8;
  localparam integer STATUS_W = 4;
  localparam integer IN_SHIFT_W = 4;
  localparam integer ANT_W = 2;
  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer CODE_W = 2;
  localparam integer PEAK_W = PFD_SAMPLE_W;
  localparam integer AGE_W = 32;
  localparam integer WORD_W = 2 * SAMPLE_W;
  localparam integer ADDR_W = PFD_LOG2N - 2;
  localparam integer SLOTS = 2;

  input wire clk;
  input wire rst_n;
  input wire sch_flush;
  input wire s_axis_ant0_tvalid;
  output wire s_axis_ant0_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant0_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant0_tuser;
  input wire s_axis_ant0_tlast;
  input wire s_axis_ant1_tvalid;
  output wire s_axis_ant1_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant1_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant1_tuser;
  input wire s_axis_ant1_tlast;
  input wire s_axis_ant2_tvalid;
  output wire s_axis_ant2_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant2_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant2_tuser;
  input wire s_axis_ant2_tlast;
  input wire s_axis_ant3_tvalid;
  output wire s_axis_ant3_tready;
  input wire [SAMPLE_W-1:0] s_axis_ant3_tdata;
  input wire [PFD_TUSER_W-1:0] s_axis_ant3_tuser;
  input wire s_axis_ant3_tlast;
  input wire ctl_enable;
  input wire sch_job_waiting;
  input wire sch_bind_valid;
  input wire sch_bind_slot;
  input wire [PFD_BLOCK_W-1:0] sch_bind_block;
  input wire [PORTS-1:0] sch_bind_mask;
  input wire [PREFIX_W-1:0] sch_bind_prefix;
  output wire fft_rx_done;
  output wire fft_rx_slot;
  output wire [STATUS_W-1:0] fft_rx_code;
  output wire [IN_SHIFT_W-1:0] fft_rx_shift;
  output wire [AGE_W-1:0] fft_rx_age;
  output wire fft_rx_captured;
  output wire [SLOTS-1:0] fft_rx_beat;
  input wire sch_rx_stop;
  input wire sch_rx_stop_slot;
  input wire sch_fwd_start;
  input wire sch_fwd_src;
  input wire sch_fwd_slot;
  input wire [ANT_W-1:0] sch_fwd_ant;
  input wire [IN_SHIFT_W-1:0] sch_fwd_shift;
  output wire fft_fwd_idle;
  input wire ilv_gather_valid;
  input wire [PFD_PAIR_W-1:0] ilv_gather_data;
  output wire fft_fwd_valid;
  output wire [BEAT_W-1:0] fft_fwd_addr;
  output wire [PFD_PAIR_W-1:0] fft_fwd_data;
  output wire fft_fwd_last;
  input wire sch_slot_release;
  input wire sch_slot_release_slot;
  input wire sch_inv_valid;
  input wire [PFD_YPAIR_W-1:0] sch_inv_data;
  // the engine counts its own beats, the bound checker compares them with sch_inv_last
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sch_inv_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PFD_SHIFT_W-1:0] sch_inv_sh;
  output wire fft_inv_valid;
  output wire [BEAT_W-1:0] fft_inv_addr;
  output wire [PFD_PAIR_W-1:0] fft_inv_data;
  output wire fft_inv_last;
  output wire [1:0] fft_inv_sat;
  output wire fft_perr;

  // local reset release, one copy per submodule instance
  localparam integer RST_SKID = 0;
  localparam integer RST_SKID_AGE = RST_SKID + PORTS;
  localparam integer RST_BINDER = RST_SKID_AGE + PORTS;
  localparam integer RST_FRAMER = RST_BINDER + 1;
  localparam integer RST_SLOTS = RST_FRAMER + PORTS;
  localparam integer RST_FEED = RST_SLOTS + 1;
  localparam integer RST_FWD = RST_FEED + 1;
  localparam integer RST_INV = RST_FWD + 1;
  localparam integer RST_UNIT = RST_INV + 1;
  localparam integer RST_FANOUT = RST_UNIT + 1;

  wire [RST_FANOUT-1:0] rst_local_n;
  wire rst_unit_n = rst_local_n[RST_UNIT];

  pfd_rst_local #(
      .FANOUT(RST_FANOUT)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(rst_local_n)
  );

  // antenna ports behind skid buffers, so that tready comes from a register
  localparam integer BEAT_BITS = SAMPLE_W + PFD_TUSER_W + 1;

  wire [            PORTS-1:0] port_tvalid;
  wire [            PORTS-1:0] port_tready;
  wire [   PORTS*SAMPLE_W-1:0] port_tdata;
  wire [PORTS*PFD_TUSER_W-1:0] port_tuser;
  wire [            PORTS-1:0] port_tlast;
  wire [  PORTS*BEAT_BITS-1:0] port_beat;
  wire [            PORTS-1:0] beat_valid;
  wire [            PORTS-1:0] beat_ready;
  wire [  PORTS*BEAT_BITS-1:0] beat;
  wire [      PORTS*AGE_W-1:0] beat_age;

  assign port_tvalid = {
    s_axis_ant3_tvalid, s_axis_ant2_tvalid, s_axis_ant1_tvalid, s_axis_ant0_tvalid
  };
  assign port_tdata = {s_axis_ant3_tdata, s_axis_ant2_tdata, s_axis_ant1_tdata, s_axis_ant0_tdata};
  assign port_tuser = {s_axis_ant3_tuser, s_axis_ant2_tuser, s_axis_ant1_tuser, s_axis_ant0_tuser};
  assign port_tlast = {s_axis_ant3_tlast, s_axis_ant2_tlast, s_axis_ant1_tlast, s_axis_ant0_tlast};
  assign s_axis_ant0_tready = port_tready[0];
  assign s_axis_ant1_tready = port_tready[1];
  assign s_axis_ant2_tready = port_tready[2];
  assign s_axis_ant3_tready = port_tready[3];

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_skid
      assign port_beat[port*BEAT_BITS+:BEAT_BITS] = {
        port_tdata[port*SAMPLE_W+:SAMPLE_W],
        port_tuser[port*PFD_TUSER_W+:PFD_TUSER_W],
        port_tlast[port]
      };

      pfd_skid #(
          .WIDTH(BEAT_BITS)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_local_n[RST_SKID+port]),
          .in_valid (port_tvalid[port]),
          .in_ready (port_tready[port]),
          .in_data  (port_beat[port*BEAT_BITS+:BEAT_BITS]),
          .out_valid(beat_valid[port]),
          .out_ready(beat_ready[port]),
          .out_data (beat[port*BEAT_BITS+:BEAT_BITS])
      );

      pfd_skid_age #(
          .AGE_W(AGE_W)
      ) u_skid_age (
          .clk     (clk),
          .rst_n   (rst_local_n[RST_SKID_AGE+port]),
          .push    (port_tvalid[port] && port_tready[port]),
          .pop     (beat_valid[port] && beat_ready[port]),
          .head_age(beat_age[port*AGE_W+:AGE_W])
      );
    end
  endgenerate

  // announced jobs
  wire [            PORTS-1:0] job_valid;
  wire [PORTS*PFD_BLOCK_W-1:0] job_block;
  wire [   PORTS*PREFIX_W-1:0] job_prefix;
  wire [            PORTS-1:0] job_slot;
  wire [            PORTS-1:0] job_slot_free;
  wire [            PORTS-1:0] job_stop;
  wire [            PORTS-1:0] framer_done;
  wire [     PORTS*CODE_W-1:0] framer_code;
  wire [     PORTS*PEAK_W-1:0] framer_peak;
  wire [      PORTS*AGE_W-1:0] framer_age;
  wire [            PORTS-1:0] framer_beat;
  wire [            PORTS-1:0] framer_wait;

  pfd_fft_binder u_binder (
      .clk          (clk),
      .rst_n        (rst_local_n[RST_BINDER]),
      .bind_valid   (sch_bind_valid),
      .bind_slot    (sch_bind_slot),
      .bind_block   (sch_bind_block),
      .bind_mask    (sch_bind_mask),
      .bind_prefix  (sch_bind_prefix),
      .release_valid(sch_slot_release),
      .release_slot (sch_slot_release_slot),
      .stop_valid   (sch_rx_stop),
      .stop_slot    (sch_rx_stop_slot),
      .done         (framer_done),
      .done_code    (framer_code),
      .done_peak    (framer_peak),
      .done_age     (framer_age),
      .capture_beat (framer_beat),
      .start_wait   (framer_wait),
      .job_valid    (job_valid),
      .job_block    (job_block),
      .job_prefix   (job_prefix),
      .job_slot     (job_slot),
      .job_slot_free(job_slot_free),
      .job_stop     (job_stop),
      .rx_done      (fft_rx_done),
      .rx_slot      (fft_rx_slot),
      .rx_code      (fft_rx_code),
      .rx_shift     (fft_rx_shift),
      .rx_age       (fft_rx_age),
      .rx_captured  (fft_rx_captured),
      .rx_beat      (fft_rx_beat)
  );

  // framers
  wire [       PORTS-1:0] write_valid;
  wire [       PORTS-1:0] write_slot;
  wire [       PORTS-1:0] write_half;
  wire [PORTS*ADDR_W-1:0] write_addr;
  wire [PORTS*WORD_W-1:0] write_data;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_framer
      pfd_fft_framer u_framer (
          .clk          (clk),
          .rst_n        (rst_local_n[RST_FRAMER+port]),
          .enable       (ctl_enable),
          .s_tvalid     (beat_valid[port]),
          .s_tready     (beat_ready[port]),
          .s_tdata      (beat[port*BEAT_BITS+PFD_TUSER_W+1+:SAMPLE_W]),
          .s_tuser      (beat[port*BEAT_BITS+1+:PFD_TUSER_W]),
          .s_tlast      (beat[port*BEAT_BITS]),
          .s_age        (beat_age[port*AGE_W+:AGE_W]),
          .job_valid    (job_valid[port]),
          .job_block    (job_block[port*PFD_BLOCK_W+:PFD_BLOCK_W]),
          .job_prefix   (job_prefix[port*PREFIX_W+:PREFIX_W]),
          .job_slot     (job_slot[port]),
          .job_slot_free(job_slot_free[port]),
          .job_stop     (job_stop[port]),
          .job_waiting  (sch_job_waiting),
          .done         (framer_done[port]),
          .done_code    (framer_code[port*CODE_W+:CODE_W]),
          .done_peak    (framer_peak[port*PEAK_W+:PEAK_W]),
          .done_age     (framer_age[port*AGE_W+:AGE_W]),
          .capture_beat (framer_beat[port]),
          .start_wait   (framer_wait[port]),
          .write_valid  (write_valid[port]),
          .write_slot   (write_slot[port]),
          .write_half   (write_half[port]),
          .write_addr   (write_addr[port*ADDR_W+:ADDR_W]),
          .write_data   (write_data[port*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // sample slots
  wire              read_valid;
  wire              read_slot;
  wire [ ANT_W-1:0] read_antenna;
  wire [ADDR_W-1:0] read_addr;
  wire [WORD_W-1:0] read_half_0;
  wire [WORD_W-1:0] read_half_1;
  wire              slots_perr;

  pfd_fft_slots u_slots (
      .clk         (clk),
      .rst_n       (rst_local_n[RST_SLOTS]),
      .write_valid (write_valid),
      .write_slot  (write_slot),
      .write_half  (write_half),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_valid  (read_valid),
      .read_slot   (read_slot),
      .read_antenna(read_antenna),
      .read_addr   (read_addr),
      .read_half_0 (read_half_0),
      .read_half_1 (read_half_1),
      .perr        (slots_perr)
  );

  // flush copies, one per engine to split the fan-out; reception is never flushed
  reg fwd_flush_q;
  reg inv_flush_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      fwd_flush_q <= 1'b0;
      inv_flush_q <= 1'b0;
    end else begin
      fwd_flush_q <= sch_flush;
      inv_flush_q <= sch_flush;
    end
  end

  // forward engine and its source
  wire                  engine_valid;
  wire [IN_SHIFT_W-1:0] engine_shift;
  wire                  engine_soft;
  wire [PFD_PAIR_W-1:0] engine_data;
  wire                  fwd_perr;

  pfd_fft_feed u_feed (
      .clk          (clk),
      .rst_n        (rst_local_n[RST_FEED]),
      .flush        (fwd_flush_q),
      .start        (sch_fwd_start),
      .start_source (sch_fwd_src),
      .start_slot   (sch_fwd_slot),
      .start_antenna(sch_fwd_ant),
      .start_shift  (sch_fwd_shift),
      .idle         (fft_fwd_idle),
      .gather_valid (ilv_gather_valid),
      .gather_data  (ilv_gather_data),
      .read_valid   (read_valid),
      .read_slot    (read_slot),
      .read_antenna (read_antenna),
      .read_addr    (read_addr),
      .read_half_0  (read_half_0),
      .read_half_1  (read_half_1),
      .engine_valid (engine_valid),
      .engine_shift (engine_shift),
      .engine_soft  (engine_soft),
      .engine_data  (engine_data)
  );

  pfd_fft_fwd u_fwd (
      .clk      (clk),
      .rst_n    (rst_local_n[RST_FWD]),
      .flush    (fwd_flush_q),
      .in_valid (engine_valid),
      .in_shift (engine_shift),
      .in_soft  (engine_soft),
      .in_data  (engine_data),
      .out_valid(fft_fwd_valid),
      .out_index(fft_fwd_addr),
      .out_last (fft_fwd_last),
      .out_data (fft_fwd_data),
      .perr     (fwd_perr)
  );

  // inverse engine
  wire inv_perr;

  pfd_fft_inv u_inv (
      .clk      (clk),
      .rst_n    (rst_local_n[RST_INV]),
      .flush    (inv_flush_q),
      .in_valid (sch_inv_valid),
      .in_data  (sch_inv_data),
      .in_sh    (sch_inv_sh),
      .out_valid(fft_inv_valid),
      .out_index(fft_inv_addr),
      .out_last (fft_inv_last),
      .out_data (fft_inv_data),
      .out_sat  (fft_inv_sat),
      .perr     (inv_perr)
  );

  // parity errors
  reg perr_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= slots_perr || fwd_perr || inv_perr;
    end
  end

  assign fft_perr = perr_q;

endmodule
