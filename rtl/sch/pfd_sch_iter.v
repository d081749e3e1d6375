module pfd_sch_iter (
    clk,
    rst_n,
    head_desc,
    job_begin,
    job_active,
    job_failed,
    clear,
    pass_start,
    iteration,
    fft_fwd_idle,
    soft_go,
    soft_user,
    soft_idle,
    slv_out_valid,
    slv_out_clamps,
    slv_q0_valid,
    slv_q0,
    ic_sh_valid,
    ic_sh,
    q0_seen,
    sh_seen,
    map_var_valid,
    map_var_user,
    map_var,
    map_sv_peak,
    sch_gather_start,
    sch_gather_user,
    gather_user,
    ilv_gather_valid,
    ilv_gather_last,
    dec_done_valid,
    dec_done_user,
    dec_done_crc,
    sch_rel_valid,
    sch_rel_send,
    sch_rel_header,
    next_running,
    any_continue,
    all_decided,
    all_gathered,
    var_bus,
    sv_bus,
    q0_bus,
    sh_bus,
    fb,
    crc_ok,
    iters,
    pivots
);

  `include "pfd_defs.vh"

  parameter integer USERS = PFD_NU;

  localparam integer VAR_BUS_W = USERS * PFD_VAR_W;
  localparam integer Q0_BUS_W = USERS * PFD_GAIN_W;
  localparam integer SH_BUS_W = USERS * PFD_SHIFT_W;

  localparam integer USER_W = 3;
  localparam integer SHIFT_W = 4;
  localparam integer ITER_W = 4;
  localparam integer CAP_W = 4;
  localparam integer PIVOTS_W = 16;
  localparam integer LANES = 2;

  localparam [PFD_VAR_W-1:0] VAR_ONE = PFD_VAR_ONE[PFD_VAR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [PFD_DESC_W-1:0] head_desc;
  input wire job_begin;
  input wire job_active;
  input wire job_failed;
  input wire clear;
  input wire pass_start;
  input wire [ITER_W-1:0] iteration;
  input wire fft_fwd_idle;
  output wire soft_go;
  output wire [USER_W-1:0] soft_user;
  output wire soft_idle;
  input wire slv_out_valid;
  input wire [2:0] slv_out_clamps;
  input wire slv_q0_valid;
  input wire [Q0_BUS_W-1:0] slv_q0;
  input wire ic_sh_valid;
  input wire [SH_BUS_W-1:0] ic_sh;
  output wire q0_seen;
  output wire sh_seen;
  input wire [LANES-1:0] map_var_valid;
  input wire [LANES*USER_W-1:0] map_var_user;
  input wire [LANES*PFD_VAR_W-1:0] map_var;
  input wire [LANES*PFD_SV_W-1:0] map_sv_peak;
  output wire sch_gather_start;
  output wire [USER_W-1:0] sch_gather_user;
  output wire [USER_W-1:0] gather_user;
  input wire ilv_gather_valid;
  input wire ilv_gather_last;
  input wire [LANES-1:0] dec_done_valid;
  input wire [LANES*USER_W-1:0] dec_done_user;
  input wire [LANES-1:0] dec_done_crc;
  output reg [LANES-1:0] sch_rel_valid;
  output reg [LANES-1:0] sch_rel_send;
  output reg [LANES*PFD_BITS_W-1:0] sch_rel_header;
  output wire [USERS-1:0] next_running;
  output wire any_continue;
  output wire all_decided;
  output wire all_gathered;
  output wire [VAR_BUS_W-1:0] var_bus;
  output wire [USERS*SHIFT_W-1:0] sv_bus;
  output wire [Q0_BUS_W-1:0] q0_bus;
  output wire [SH_BUS_W-1:0] sh_bus;
  output wire [USERS-1:0] fb;
  output wire [USERS-1:0] crc_ok;
  output wire [USERS*ITER_W-1:0] iters;
  output wire [PIVOTS_W-1:0] pivots;

  function [USER_W-1:0] lowest_user;
    input [USERS-1:0] mask;
    integer position;
    begin
      lowest_user = {USER_W{1'b0}};
      for (position = USERS - 1; position >= 0; position = position - 1) begin
        if (mask[position]) begin
          lowest_user = position[USER_W-1:0];
        end
      end
    end
  endfunction

  // transform input shift from a peak, as for the antennas
  function [SHIFT_W-1:0] input_shift;
    input [PFD_SV_W-1:0] peak;
    integer position;
    reg [SHIFT_W-1:0] length;
    begin
      length = {SHIFT_W{1'b0}};
      for (position = 0; position < PFD_SV_W - 1; position = position + 1) begin
        if (peak[position]) begin
          length = position[SHIFT_W-1:0] + 1'b1;
        end
      end
      if (peak[PFD_SV_W-1] || (length == {SHIFT_W{1'b0}})) begin
        input_shift = {SHIFT_W{1'b0}};
      end else begin
        input_shift = 4'd15 - length;
      end
    end
  endfunction

  // descriptor fields of the head job
  wire [PFD_TAG_W-1:0] job_tag = head_desc[PFD_D_TAG+:PFD_TAG_W];
  wire [USERS-1:0] job_users = head_desc[PFD_D_USERS+:USERS];
  reg [USERS*CAP_W-1:0] job_caps;
  reg [USERS-1:0] job_modes;
  integer user;

  always @* begin
    for (user = 0; user < USERS; user = user + 1) begin
      job_caps[user*CAP_W+:CAP_W] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_CAP+:CAP_W];
      job_modes[user] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_MODE];
    end
  end

  // per-user state
  reg [VAR_BUS_W-1:0] var_q;
  reg [VAR_BUS_W-1:0] var_new_q;
  reg [USERS*SHIFT_W-1:0] sv_q;
  reg [USERS*SHIFT_W-1:0] sv_new_q;
  reg [Q0_BUS_W-1:0] q0_q;
  reg [SH_BUS_W-1:0] sh_q;
  reg [USERS*ITER_W-1:0] iters_q;
  reg [USERS-1:0] fb_q;
  reg [USERS-1:0] released_q;
  reg [USERS-1:0] crc_ok_q;
  reg [USERS-1:0] running_q;
  reg [USERS-1:0] decided_q;
  reg [USERS-1:0] continue_q;
  reg [USERS-1:0] var_ready_q;
  reg [USERS-1:0] issued_q;
  reg [USERS-1:0] gathered_q;
  reg q0_seen_q;
  reg sh_seen_q;
  reg [PIVOTS_W-1:0] pivots_q;
  reg [USER_W-1:0] queue_user_q[0:1];
  reg [1:0] queue_count_q;
  reg [1:0] queue_fwd_q;

  assign next_running = job_users & ~released_q;

  // feedback gathers. A decided user is gathered at once while any user of the iteration may still
  // go on, because pfd_ilv reuses its soft-value buffer two users later on the lane.
  reg [USERS-1:0] may_continue;

  assign any_continue = |continue_q;

  always @* begin
    for (user = 0; user < USERS; user = user + 1) begin
      may_continue[user] = running_q[user] && !decided_q[user] &&
          (job_caps[user*CAP_W+:CAP_W] > iteration);
    end
  end

  wire gather_wanted = any_continue || (|may_continue);
  wire [USERS-1:0] gather_pending = decided_q & var_ready_q & ~issued_q &
      (continue_q | {USERS{gather_wanted}});
  wire [USER_W-1:0] gather_pick = lowest_user(gather_pending);

  // pfd_ilv takes a gather while another runs, and the forward engine starts each one when it is
  // idle, which is no later than the last beat of the one before
  wire gather_go = job_active && !job_failed && (queue_count_q != 2'd2) && (|gather_pending);
  wire gather_pop = ilv_gather_valid && ilv_gather_last;

  assign soft_user = queue_user_q[queue_fwd_q[0]];
  assign soft_go = fft_fwd_idle && (queue_fwd_q != queue_count_q) && !clear;
  assign soft_idle = (queue_fwd_q == queue_count_q);

  // iteration end
  assign all_decided = ((decided_q & running_q) == running_q);
  assign all_gathered = ((gathered_q & running_q) == running_q);

  // gains, shifts and pivot clamps of the pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q0_q      <= {Q0_BUS_W{1'b0}};
      sh_q      <= {SH_BUS_W{1'b0}};
      q0_seen_q <= 1'b0;
      sh_seen_q <= 1'b0;
      pivots_q  <= {PIVOTS_W{1'b0}};
    end else begin
      if (pass_start) begin
        q0_seen_q <= 1'b0;
        sh_seen_q <= 1'b0;
      end else begin
        if (slv_q0_valid) begin
          q0_q      <= slv_q0;
          q0_seen_q <= 1'b1;
        end
        if (ic_sh_valid) begin
          sh_q      <= ic_sh;
          sh_seen_q <= 1'b1;
        end
      end
      if (clear) begin
        q0_seen_q <= 1'b0;
        sh_seen_q <= 1'b0;
      end

      // a job flushed before its first pass reports no clamps
      if (pass_start || job_begin) begin
        pivots_q <= {PIVOTS_W{1'b0}};
      end else if (slv_out_valid) begin
        if ({1'b0, pivots_q} + {{(PIVOTS_W - 2) {1'b0}}, slv_out_clamps} > {1'b0, {PIVOTS_W{1'b1}}}) begin
          pivots_q <= {PIVOTS_W{1'b1}};
        end else begin
          pivots_q <= pivots_q + {{(PIVOTS_W - 3) {1'b0}}, slv_out_clamps};
        end
      end
    end
  end

  // decoded blocks: release on a passed CRC or at the cap, a user without gain never passes
  reg [LANES-1:0] lane_release;
  reg [LANES-1:0] lane_crc_ok;
  reg [USER_W-1:0] lane_user[0:LANES-1];
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_user[lane] = dec_done_user[lane*USER_W+:USER_W];
      lane_crc_ok[lane] = dec_done_crc[lane] &&
          (q0_q[lane_user[lane]*PFD_GAIN_W+:PFD_GAIN_W] != {PFD_GAIN_W{1'b0}});
      lane_release[lane] = lane_crc_ok[lane] ||
          (iteration >= job_caps[lane_user[lane]*CAP_W+:CAP_W]);
    end
  end

  // a failed job releases every later decision without its packet, so the iteration drains as
  // one in which no user goes on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_rel_valid  <= {LANES{1'b0}};
      sch_rel_send   <= {LANES{1'b0}};
      sch_rel_header <= {(LANES * PFD_BITS_W) {1'b0}};
    end else begin
      sch_rel_valid <= dec_done_valid;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (dec_done_valid[lane]) begin
          sch_rel_send[lane] <= lane_release[lane] && !job_failed;
          sch_rel_header[lane*PFD_BITS_W+:PFD_BITS_W] <= {
            15'd0,
            job_modes[lane_user[lane]],
            iteration,
            lane_crc_ok[lane],
            lane_user[lane],
            job_tag
          };
        end
      end
    end
  end

  // user state across iterations
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_q       <= {VAR_BUS_W{1'b0}};
      var_new_q   <= {VAR_BUS_W{1'b0}};
      sv_q        <= {(USERS * SHIFT_W) {1'b0}};
      sv_new_q    <= {(USERS * SHIFT_W) {1'b0}};
      iters_q     <= {(USERS * ITER_W) {1'b0}};
      fb_q        <= {USERS{1'b0}};
      released_q  <= {USERS{1'b0}};
      crc_ok_q    <= {USERS{1'b0}};
      running_q   <= {USERS{1'b0}};
      decided_q   <= {USERS{1'b0}};
      continue_q  <= {USERS{1'b0}};
      var_ready_q <= {USERS{1'b0}};
      issued_q    <= {USERS{1'b0}};
      gathered_q  <= {USERS{1'b0}};
    end else begin
      if (job_begin) begin
        for (user = 0; user < USERS; user = user + 1) begin
          var_q[user*PFD_VAR_W+:PFD_VAR_W] <= job_users[user] ? VAR_ONE : {PFD_VAR_W{1'b0}};
        end
        sv_q       <= {(USERS * SHIFT_W) {1'b0}};
        iters_q    <= {(USERS * ITER_W) {1'b0}};
        fb_q       <= {USERS{1'b0}};
        released_q <= {USERS{1'b0}};
        crc_ok_q   <= {USERS{1'b0}};
        running_q  <= {USERS{1'b0}};
        decided_q  <= {USERS{1'b0}};
        continue_q <= {USERS{1'b0}};
      end

      if (pass_start) begin
        running_q   <= next_running;
        decided_q   <= {USERS{1'b0}};
        continue_q  <= {USERS{1'b0}};
        var_ready_q <= {USERS{1'b0}};
        issued_q    <= {USERS{1'b0}};
        gathered_q  <= {USERS{1'b0}};
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (dec_done_valid[lane]) begin
          iters_q[lane_user[lane]*ITER_W+:ITER_W] <= iteration;
          decided_q[lane_user[lane]] <= 1'b1;
          continue_q[lane_user[lane]] <= !lane_release[lane] && !job_failed;
          released_q[lane_user[lane]] <= lane_release[lane] || job_failed;
          crc_ok_q[lane_user[lane]] <= lane_crc_ok[lane];
        end
        if (map_var_valid[lane]) begin
          var_new_q[map_var_user[lane*USER_W+:USER_W]*PFD_VAR_W+:PFD_VAR_W] <=
              map_var[lane*PFD_VAR_W+:PFD_VAR_W];
          sv_new_q[map_var_user[lane*USER_W+:USER_W]*SHIFT_W+:SHIFT_W] <= input_shift(
              map_sv_peak[lane*PFD_SV_W+:PFD_SV_W]
          );
          var_ready_q[map_var_user[lane*USER_W+:USER_W]] <= 1'b1;
        end
      end

      if (soft_go) begin
        gathered_q[soft_user] <= 1'b1;
      end
      if (gather_go) begin
        issued_q[gather_pick] <= 1'b1;
        fb_q[gather_pick] <= 1'b1;
        var_q[gather_pick*PFD_VAR_W+:PFD_VAR_W] <= var_new_q[gather_pick*PFD_VAR_W+:PFD_VAR_W];
        sv_q[gather_pick*SHIFT_W+:SHIFT_W] <= sv_new_q[gather_pick*SHIFT_W+:SHIFT_W];
      end

      // flushed job
      if (clear) begin
        running_q   <= {USERS{1'b0}};
        decided_q   <= {USERS{1'b0}};
        continue_q  <= {USERS{1'b0}};
        var_ready_q <= {USERS{1'b0}};
        issued_q    <= {USERS{1'b0}};
        gathered_q  <= {USERS{1'b0}};
      end
    end
  end

  // gathers handed to pfd_ilv, oldest first, and how many of them the forward engine has started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_user_q[0] <= {USER_W{1'b0}};
      queue_user_q[1] <= {USER_W{1'b0}};
      queue_count_q   <= 2'd0;
      queue_fwd_q     <= 2'd0;
    end else begin
      if (gather_pop) begin
        queue_user_q[0] <= queue_user_q[1];
      end
      if (gather_go) begin
        queue_user_q[queue_count_q[0]^gather_pop] <= gather_pick;
      end
      if (clear) begin
        queue_count_q <= 2'd0;
        queue_fwd_q   <= 2'd0;
      end else begin
        queue_count_q <= queue_count_q + {1'b0, gather_go} - {1'b0, gather_pop};
        queue_fwd_q   <= queue_fwd_q + {1'b0, soft_go} - {1'b0, gather_pop};
      end
    end
  end

  assign sch_gather_start = gather_go;
  assign sch_gather_user = gather_pick;
  assign gather_user = queue_user_q[0];
  assign q0_seen = q0_seen_q;
  assign sh_seen = sh_seen_q;
  assign var_bus = var_q;
  assign sv_bus = sv_q;
  assign q0_bus = q0_q;
  assign sh_bus = sh_q;
  assign fb = fb_q;
  assign crc_ok = crc_ok_q;
  assign iters = iters_q;
  assign pivots = pivots_q;

endmodule
