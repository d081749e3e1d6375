module pfd_ic_comb (
    clk,
    rst_n,
    flush,
    slv_out_valid,
    slv_out_pos,
    slv_out_x,
    slv_out_r,
    slv_q0_valid,
    slv_q0,
    resid_first,
    resid_last,
    resid_users,
    resid_shift,
    resid_e,
    ic_y_valid,
    ic_y_pos,
    ic_y_data,
    ic_sh_valid,
    ic_sh
);

  `include "pfd_defs.vh"

  localparam integer POS_W = PFD_LOG2N;
  localparam integer SE_W = PFD_EH_W + 1;
  localparam integer GROUP = PFD_NU / 2;
  localparam integer X_CPLX_W = 2 * PFD_X_W;
  localparam integer E_CPLX_W = 2 * PFD_E_W;
  localparam integer Y_CPLX_W = 2 * PFD_Y_W;
  localparam integer GROUP_Y_W = GROUP * Y_CPLX_W;
  localparam integer TAG_W = 2 + GROUP + POS_W;

  // x splits into a signed high half and an unsigned low half, one partial product each
  localparam integer X_LOW_W = PFD_X_W / 2;
  localparam integer X_HIGH_W = PFD_X_W - X_LOW_W;
  localparam integer HIGH_W = X_HIGH_W + PFD_E_W + 1;
  localparam integer LOW_W = X_LOW_W + PFD_E_W + 1;
  localparam integer HIGH_SHIFTED_W = HIGH_W + X_LOW_W;
  localparam integer YSUM_W = PFD_X_W + PFD_E_W + 3;

  // shift r + s + eh - 9 is coded as m = r + s + eh, so m = 0 is the largest left shift
  localparam integer CODE_W = PFD_NORM_W + 1;
  localparam integer SCALED_W = YSUM_W + PFD_Y_LSHIFT + 1;
  localparam integer ROUNDED_W = SCALED_W - 1;
  localparam [CODE_W-1:0] CODE_MAX = ROUNDED_W[CODE_W-1:0];
  localparam signed [PFD_Y_W-1:0] Y_MAX = {1'b0, {(PFD_Y_W - 1) {1'b1}}};
  localparam signed [PFD_Y_W-1:0] Y_MIN = {1'b1, {(PFD_Y_W - 1) {1'b0}}};
  localparam integer LEN_W = 5;
  localparam [LEN_W-1:0] PEAK_BIAS = PFD_INV_PEAK_BIAS[LEN_W-1:0];
  localparam [LEN_W:0] GAIN_BIAS = PFD_INV_GAIN_BIAS[LEN_W:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire slv_out_valid;
  input wire [POS_W-1:0] slv_out_pos;
  input wire [PFD_X_BUS_W-1:0] slv_out_x;
  input wire [PFD_NORM_W-1:0] slv_out_r;
  input wire slv_q0_valid;
  input wire [PFD_Q0_BUS_W-1:0] slv_q0;
  input wire resid_first;
  input wire resid_last;
  input wire [PFD_NU-1:0] resid_users;
  input wire [SE_W-1:0] resid_shift;
  input wire [PFD_NA*E_CPLX_W-1:0] resid_e;
  output wire ic_y_valid;
  output wire [POS_W-1:0] ic_y_pos;
  output wire [PFD_Y_BUS_W-1:0] ic_y_data;
  output wire ic_sh_valid;
  output wire [PFD_SH_BUS_W-1:0] ic_sh;

  // solver beat capture, the residual word arrives from the delay buffer one cycle later
  reg valid_c1;
  reg hold_c1;
  reg [PFD_X_BUS_W-1:0] x_c1;
  reg [PFD_NORM_W-1:0] r_c1;
  reg [POS_W-1:0] pos_c1;
  reg [PFD_NA*E_CPLX_W-1:0] e_hold_q;
  reg [CODE_W-1:0] code_hold_q;
  reg first_hold_q;
  reg last_hold_q;
  reg [GROUP-1:0] users_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
      hold_c1  <= 1'b0;
    end else if (flush) begin
      valid_c1 <= 1'b0;
      hold_c1  <= 1'b0;
    end else begin
      valid_c1 <= slv_out_valid;
      hold_c1  <= valid_c1;
    end
  end

  wire [CODE_W-1:0] code_new = {1'b0, r_c1} + {{(CODE_W - SE_W) {1'b0}}, resid_shift};

  always @(posedge clk) begin
    if (slv_out_valid) begin
      x_c1   <= slv_out_x;
      r_c1   <= slv_out_r;
      pos_c1 <= slv_out_pos;
    end
    if (valid_c1) begin
      e_hold_q     <= resid_e;
      code_hold_q  <= code_new;
      first_hold_q <= resid_first;
      last_hold_q  <= resid_last;
      users_hold_q <= resid_users[GROUP+:GROUP];
    end
  end

  // two slots per beat, users 0 to 3 first
  wire slot_i = valid_c1 || hold_c1;
  wire phase_i = hold_c1;
  wire [PFD_NA*E_CPLX_W-1:0] e_op = hold_c1 ? e_hold_q : resid_e;
  wire [CODE_W-1:0] code_i = hold_c1 ? code_hold_q : code_new;
  wire first_i = hold_c1 ? first_hold_q : resid_first;
  wire last_i = hold_c1 ? last_hold_q : resid_last;
  wire [GROUP-1:0] users_i = hold_c1 ? users_hold_q : resid_users[0+:GROUP];

  reg valid_s2;
  reg valid_s3;
  reg valid_s4;
  reg valid_s5;
  reg valid_s6;
  reg phase_s2;
  reg phase_s3;
  reg phase_s4;
  reg phase_s5;
  reg phase_s6;
  reg [CODE_W-1:0] code_s2;
  reg [CODE_W-1:0] code_s3;
  reg [TAG_W-1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [TAG_W-1:0] tag_s4;
  reg [1:0] flags_s5;
  reg [1:0] flags_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      phase_s2 <= 1'b0;
      phase_s3 <= 1'b0;
      phase_s4 <= 1'b0;
      phase_s5 <= 1'b0;
      phase_s6 <= 1'b0;
    end else if (flush) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      phase_s2 <= 1'b0;
      phase_s3 <= 1'b0;
      phase_s4 <= 1'b0;
      phase_s5 <= 1'b0;
      phase_s6 <= 1'b0;
    end else begin
      valid_s2 <= slot_i;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      phase_s2 <= phase_i;
      phase_s3 <= phase_s2;
      phase_s4 <= phase_s3;
      phase_s5 <= phase_s4;
      phase_s6 <= phase_s5;
    end
  end

  always @(posedge clk) begin
    if (slot_i) begin
      code_s2 <= code_i;
      tag_s2  <= {first_i, last_i, users_i, pos_c1};
    end
    if (valid_s2) begin
      code_s3 <= code_s2;
      tag_s3  <= tag_s2;
    end
    if (valid_s3) begin
      tag_s4 <= tag_s3;
    end
    if (valid_s4) begin
      flags_s5 <= tag_s4[TAG_W-1-:2];
    end
    if (valid_s5) begin
      flags_s6 <= flags_s5;
    end
  end

  wire [CODE_W-1:0] code_clamped = (code_s3 > CODE_MAX) ? CODE_MAX : code_s3;

  // combiner output register, written one group at a time
  reg [PFD_Y_BUS_W-1:0] y_q;
  reg y_valid_q;
  reg [POS_W-1:0] y_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_valid_q <= 1'b0;
    end else if (flush) begin
      y_valid_q <= 1'b0;
    end else begin
      y_valid_q <= valid_s4 && phase_s4;
    end
  end

  always @(posedge clk) begin
    if (valid_s4 && phase_s4) begin
      y_pos_q <= tag_s4[POS_W-1:0];
    end
  end

  // peak magnitude of the group that was just written
  wire [GROUP_Y_W-1:0] y_group = phase_s5 ? y_q[GROUP_Y_W+:GROUP_Y_W] : y_q[0+:GROUP_Y_W];
  reg [GROUP*PFD_Y_W-1:0] mag_s6;
  reg [PFD_NU*PFD_Y_W-1:0] peak_q;

  genvar user;
  genvar ant;

  generate
    for (user = 0; user < GROUP; user = user + 1) begin : g_user
      wire [PFD_NA*HIGH_W-1:0] re_high;
      wire [PFD_NA*HIGH_W-1:0] im_high;
      wire [ PFD_NA*LOW_W-1:0] re_low;
      wire [ PFD_NA*LOW_W-1:0] im_low;

      for (ant = 0; ant < PFD_NA; ant = ant + 1) begin : g_ant
        localparam integer LOW = X_CPLX_W * (PFD_NA * user + ant);
        localparam integer HIGH = X_CPLX_W * (PFD_NA * (GROUP + user) + ant);

        wire [X_CPLX_W-1:0] x_sel = phase_i ? x_c1[HIGH+:X_CPLX_W] : x_c1[LOW+:X_CPLX_W];
        wire signed [X_HIGH_W-1:0] xr_high = x_sel[X_LOW_W+:X_HIGH_W];
        wire signed [X_HIGH_W-1:0] xi_high = x_sel[PFD_X_W+X_LOW_W+:X_HIGH_W];
        wire signed [X_LOW_W:0] xr_low = {1'b0, x_sel[0+:X_LOW_W]};
        wire signed [X_LOW_W:0] xi_low = {1'b0, x_sel[PFD_X_W+:X_LOW_W]};
        wire signed [PFD_E_W-1:0] er = e_op[ant*E_CPLX_W+:PFD_E_W];
        wire signed [PFD_E_W-1:0] ei = e_op[ant*E_CPLX_W+PFD_E_W+:PFD_E_W];

        // partial complex products
        wire signed [HIGH_W-1:0] pr_high = xr_high * er - xi_high * ei;
        wire signed [HIGH_W-1:0] pi_high = xr_high * ei + xi_high * er;
        wire signed [LOW_W-1:0] pr_low = xr_low * er - xi_low * ei;
        wire signed [LOW_W-1:0] pi_low = xr_low * ei + xi_low * er;

        reg [HIGH_W-1:0] pr_high_s2;
        reg [HIGH_W-1:0] pi_high_s2;
        reg [LOW_W-1:0] pr_low_s2;
        reg [LOW_W-1:0] pi_low_s2;

        always @(posedge clk) begin
          if (slot_i) begin
            pr_high_s2 <= pr_high;
            pi_high_s2 <= pi_high;
            pr_low_s2  <= pr_low;
            pi_low_s2  <= pi_low;
          end
        end

        assign re_high[ant*HIGH_W+:HIGH_W] = pr_high_s2;
        assign im_high[ant*HIGH_W+:HIGH_W] = pi_high_s2;
        assign re_low[ant*LOW_W+:LOW_W] = pr_low_s2;
        assign im_low[ant*LOW_W+:LOW_W] = pi_low_s2;
      end

      // exact sum over the antennas
      wire [YSUM_W*2*PFD_NA-1:0] re_terms;
      wire [YSUM_W*2*PFD_NA-1:0] im_terms;

      for (ant = 0; ant < PFD_NA; ant = ant + 1) begin : g_term
        wire [HIGH_W-1:0] rh = re_high[ant*HIGH_W+:HIGH_W];
        wire [HIGH_W-1:0] ih = im_high[ant*HIGH_W+:HIGH_W];
        wire [ LOW_W-1:0] rl = re_low[ant*LOW_W+:LOW_W];
        wire [ LOW_W-1:0] il = im_low[ant*LOW_W+:LOW_W];

        assign re_terms[2*ant*YSUM_W+:YSUM_W] = {
          {(YSUM_W - HIGH_SHIFTED_W) {rh[HIGH_W-1]}}, rh, {X_LOW_W{1'b0}}
        };
        assign im_terms[2*ant*YSUM_W+:YSUM_W] = {
          {(YSUM_W - HIGH_SHIFTED_W) {ih[HIGH_W-1]}}, ih, {X_LOW_W{1'b0}}
        };
        assign re_terms[(2*ant+1)*YSUM_W+:YSUM_W] = {{(YSUM_W - LOW_W) {rl[LOW_W-1]}}, rl};
        assign im_terms[(2*ant+1)*YSUM_W+:YSUM_W] = {{(YSUM_W - LOW_W) {il[LOW_W-1]}}, il};
      end

      wire [YSUM_W-1:0] ysum_re = re_terms[0*YSUM_W+:YSUM_W] + re_terms[1*YSUM_W+:YSUM_W] +
          re_terms[2*YSUM_W+:YSUM_W] + re_terms[3*YSUM_W+:YSUM_W] +
          re_terms[4*YSUM_W+:YSUM_W] + re_terms[5*YSUM_W+:YSUM_W] +
          re_terms[6*YSUM_W+:YSUM_W] + re_terms[7*YSUM_W+:YSUM_W];
      wire [YSUM_W-1:0] ysum_im = im_terms[0*YSUM_W+:YSUM_W] + im_terms[1*YSUM_W+:YSUM_W] +
          im_terms[2*YSUM_W+:YSUM_W] + im_terms[3*YSUM_W+:YSUM_W] +
          im_terms[4*YSUM_W+:YSUM_W] + im_terms[5*YSUM_W+:YSUM_W] +
          im_terms[6*YSUM_W+:YSUM_W] + im_terms[7*YSUM_W+:YSUM_W];

      reg [YSUM_W-1:0] ysum_re_s3;
      reg [YSUM_W-1:0] ysum_im_s3;

      always @(posedge clk) begin
        if (valid_s2) begin
          ysum_re_s3 <= ysum_re;
          ysum_im_s3 <= ysum_im;
        end
      end

      // rounding shift, ((x << 10) >>> m + 1) >> 1 covers both directions
      wire signed [SCALED_W-1:0] scaled_re = {ysum_re_s3, {(PFD_Y_LSHIFT + 1) {1'b0}}};
      wire signed [SCALED_W-1:0] scaled_im = {ysum_im_s3, {(PFD_Y_LSHIFT + 1) {1'b0}}};
      wire [SCALED_W-1:0] shifted_re = scaled_re >>> code_clamped;
      wire [SCALED_W-1:0] shifted_im = scaled_im >>> code_clamped;
      wire [ROUNDED_W-1:0] rounded_re = shifted_re[SCALED_W-1:1] +
          {{(ROUNDED_W - 1) {1'b0}}, shifted_re[0]};
      wire [ROUNDED_W-1:0] rounded_im = shifted_im[SCALED_W-1:1] +
          {{(ROUNDED_W - 1) {1'b0}}, shifted_im[0]};

      reg [ROUNDED_W-1:0] rounded_re_s4;
      reg [ROUNDED_W-1:0] rounded_im_s4;

      always @(posedge clk) begin
        if (valid_s3) begin
          rounded_re_s4 <= rounded_re;
          rounded_im_s4 <= rounded_im;
        end
      end

      // saturation to the combiner output width
      wire re_fits = rounded_re_s4[ROUNDED_W-1:PFD_Y_W-1] ==
          {(ROUNDED_W - PFD_Y_W + 1) {rounded_re_s4[ROUNDED_W-1]}};
      wire im_fits = rounded_im_s4[ROUNDED_W-1:PFD_Y_W-1] ==
          {(ROUNDED_W - PFD_Y_W + 1) {rounded_im_s4[ROUNDED_W-1]}};
      wire [PFD_Y_W-1:0] y_re = re_fits ? rounded_re_s4[PFD_Y_W-1:0] :
          (rounded_re_s4[ROUNDED_W-1] ? Y_MIN : Y_MAX);
      wire [PFD_Y_W-1:0] y_im = im_fits ? rounded_im_s4[PFD_Y_W-1:0] :
          (rounded_im_s4[ROUNDED_W-1] ? Y_MIN : Y_MAX);

      // inactive users read as zero
      wire [Y_CPLX_W-1:0] y_word = tag_s4[POS_W+user] ? {y_im, y_re} : {Y_CPLX_W{1'b0}};

      always @(posedge clk) begin
        if (valid_s4 && !phase_s4) begin
          y_q[user*Y_CPLX_W+:Y_CPLX_W] <= y_word;
        end
        if (valid_s4 && phase_s4) begin
          y_q[(GROUP+user)*Y_CPLX_W+:Y_CPLX_W] <= y_word;
        end
      end

      // peak magnitude
      wire [PFD_Y_W-1:0] g_re = y_group[user*Y_CPLX_W+:PFD_Y_W];
      wire [PFD_Y_W-1:0] g_im = y_group[user*Y_CPLX_W+PFD_Y_W+:PFD_Y_W];
      wire [PFD_Y_W-1:0] abs_re = g_re[PFD_Y_W-1] ? (~g_re + 1'b1) : g_re;
      wire [PFD_Y_W-1:0] abs_im = g_im[PFD_Y_W-1] ? (~g_im + 1'b1) : g_im;

      always @(posedge clk) begin
        if (valid_s5) begin
          mag_s6[user*PFD_Y_W+:PFD_Y_W] <= (abs_re > abs_im) ? abs_re : abs_im;
        end
      end
    end
  endgenerate

  // per-user peak over the pass, restarted by the first beat
  integer index;
  integer user_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= {(PFD_NU * PFD_Y_W) {1'b0}};
    end else if (flush) begin
      peak_q <= {(PFD_NU * PFD_Y_W) {1'b0}};
    end else if (valid_s6) begin
      for (index = 0; index < GROUP; index = index + 1) begin
        if (!phase_s6) begin
          if (flags_s6[1] || mag_s6[index*PFD_Y_W+:PFD_Y_W] > peak_q[index*PFD_Y_W+:PFD_Y_W]) begin
            peak_q[index*PFD_Y_W+:PFD_Y_W] <= mag_s6[index*PFD_Y_W+:PFD_Y_W];
          end
        end else begin
          if (flags_s6[1] ||
              mag_s6[index*PFD_Y_W+:PFD_Y_W] > peak_q[(GROUP+index)*PFD_Y_W+:PFD_Y_W]) begin
            peak_q[(GROUP+index)*PFD_Y_W+:PFD_Y_W] <= mag_s6[index*PFD_Y_W+:PFD_Y_W];
          end
        end
      end
    end
  end

  // output shift once the last beat's peaks and the pass's gains are both in
  reg done_q;
  reg peaks_done_q;
  reg gains_done_q;
  reg sh_valid_q;
  reg [PFD_SH_BUS_W-1:0] sh_q;
  reg [PFD_SH_BUS_W-1:0] sh_next;
  reg [PFD_Q0_BUS_W-1:0] q0_q;
  reg [LEN_W-1:0] length;
  reg [LEN_W:0] gain_length;
  reg [LEN_W:0] shift;
  integer bit_index;

  always @* begin
    sh_next = {PFD_SH_BUS_W{1'b0}};
    for (user_index = 0; user_index < PFD_NU; user_index = user_index + 1) begin
      length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < PFD_Y_W; bit_index = bit_index + 1) begin
        if (peak_q[user_index*PFD_Y_W+bit_index]) begin
          length = bit_index[LEN_W-1:0] + 1'b1;
        end
      end
      gain_length = {(LEN_W + 1) {1'b0}};
      for (bit_index = 0; bit_index < PFD_GAIN_W; bit_index = bit_index + 1) begin
        if (q0_q[user_index*PFD_GAIN_W+bit_index]) begin
          gain_length = bit_index[LEN_W:0] + 1'b1;
        end
      end
      shift = {(LEN_W + 1) {1'b0}};
      if (length > PEAK_BIAS) begin
        shift = {1'b0, length - PEAK_BIAS};
      end
      if (gain_length > GAIN_BIAS && gain_length - GAIN_BIAS > shift) begin
        shift = gain_length - GAIN_BIAS;
      end
      sh_next[user_index*PFD_SHIFT_W+:PFD_SHIFT_W] = shift[PFD_SHIFT_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      peaks_done_q <= 1'b0;
      gains_done_q <= 1'b0;
      sh_valid_q   <= 1'b0;
      sh_q         <= {PFD_SH_BUS_W{1'b0}};
      q0_q         <= {PFD_Q0_BUS_W{1'b0}};
    end else if (flush) begin
      done_q       <= 1'b0;
      peaks_done_q <= 1'b0;
      gains_done_q <= 1'b0;
      sh_valid_q   <= 1'b0;
      sh_q         <= {PFD_SH_BUS_W{1'b0}};
      q0_q         <= {PFD_Q0_BUS_W{1'b0}};
    end else begin
      done_q     <= valid_s6 && phase_s6 && flags_s6[0];
      sh_valid_q <= peaks_done_q && gains_done_q;
      if (valid_s6 && !phase_s6 && flags_s6[1]) begin
        peaks_done_q <= 1'b0;
        gains_done_q <= 1'b0;
      end else if (peaks_done_q && gains_done_q) begin
        peaks_done_q <= 1'b0;
        gains_done_q <= 1'b0;
        sh_q         <= sh_next;
      end else begin
        if (done_q) begin
          peaks_done_q <= 1'b1;
        end
        if (slv_q0_valid) begin
          gains_done_q <= 1'b1;
          q0_q         <= slv_q0;
        end
      end
    end
  end

  assign ic_y_valid  = y_valid_q;
  assign ic_y_pos    = y_pos_q;
  assign ic_y_data   = y_q;
  assign ic_sh_valid = sh_valid_q;
  assign ic_sh       = sh_q;

endmodule
