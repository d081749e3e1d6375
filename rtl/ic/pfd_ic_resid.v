module pfd_ic_resid (
    clk,
    rst_n,
    flush,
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
    resid_valid,
    resid_first,
    resid_last,
    resid_users,
    resid_shift,
    resid_e
);

  `include "pfd_defs.vh"

  localparam integer S_W = 4;
  localparam integer SV_W = 4;
  localparam integer RHAT_SHIFT_BASE = 12;
  localparam integer PHASES = 2;
  localparam integer PHASE_NA = PFD_NA / PHASES;
  localparam integer H_CPLX_W = 2 * PFD_EST_W;
  localparam integer R_CPLX_W = 2 * PFD_R_W;
  localparam integer V_CPLX_W = 2 * PFD_VS_W;
  localparam integer E_CPLX_W = 2 * PFD_E_W;
  localparam integer SE_W = PFD_EH_W + 1;
  localparam integer TAG_W = 2 + PFD_NU + SE_W;

  // shift 12 + sv - eh - s is coded as m = that + LEFT_MAX, so m = 0 is the largest left shift
  localparam integer LEFT_MAX = (1 << PFD_EH_W) - 1 + (1 << S_W) - 1 - RHAT_SHIFT_BASE;
  localparam integer CODE_W = 6;
  localparam integer CODE_CALC_W = CODE_W + 2;
  localparam integer CODE_BASE_VALUE = RHAT_SHIFT_BASE + LEFT_MAX;
  localparam [CODE_CALC_W-1:0] CODE_BASE = CODE_BASE_VALUE[CODE_CALC_W-1:0];

  localparam integer PROD_W = PFD_EST_W + PFD_VS_W + 1;
  localparam integer TERM_W = PROD_W + LEFT_MAX;
  localparam integer SCALED_W = TERM_W + 1;
  localparam integer PSUM_W = TERM_W + 2;
  localparam integer DIFF_W = PSUM_W + 2;
  localparam signed [PFD_E_W-1:0] E_MAX = {1'b0, {(PFD_E_W - 1) {1'b1}}};
  localparam signed [PFD_E_W-1:0] E_MIN = {1'b1, {(PFD_E_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire flush;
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
  output wire resid_valid;
  output wire resid_first;
  output wire resid_last;
  output wire [PFD_NU-1:0] resid_users;
  output wire [SE_W-1:0] resid_shift;
  output wire [PFD_NA*E_CPLX_W-1:0] resid_e;

  // beat capture
  reg valid_s1;
  reg hold_s1;
  reg [PFD_H_BUS_W-1:0] h_s1;
  reg [PFD_R_BUS_W-1:0] r_s1;
  reg [PFD_VBAR_BUS_W-1:0] vbar_s1;
  reg [PFD_NU*CODE_W-1:0] code_s1;
  reg [PFD_NA-1:0] ants_s1;
  reg first_s1;
  reg last_s1;
  reg [PFD_NU-1:0] users_s1;
  reg [SE_W-1:0] shift_s1;

  wire [PFD_VBAR_BUS_W-1:0] vbar_masked;
  wire [PFD_NU*CODE_W-1:0] code_next;

  genvar user;
  genvar ant;

  generate
    for (user = 0; user < PFD_NU; user = user + 1) begin : g_user_in
      wire [CODE_CALC_W-1:0] code_full = CODE_BASE +
          {{(CODE_CALC_W - SV_W) {1'b0}}, sch_pass_sv[user*SV_W+:SV_W]} -
          {{(CODE_CALC_W - PFD_EH_W) {1'b0}}, sch_pass_eh} -
          {{(CODE_CALC_W - S_W) {1'b0}}, sch_pass_s};

      // only users that are active and have soft symbols contribute
      assign vbar_masked[user*V_CPLX_W+:V_CPLX_W] =
          (sch_pass_users[user] && sch_pass_fb[user]) ? sch_pass_vbar[user*V_CPLX_W+:V_CPLX_W] :
          {V_CPLX_W{1'b0}};
      assign code_next[user*CODE_W+:CODE_W] = code_full[CODE_W-1:0];

      wire unused_code_top = |code_full[CODE_CALC_W-1:CODE_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      hold_s1  <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      hold_s1  <= 1'b0;
    end else begin
      valid_s1 <= sch_pass_valid;
      hold_s1  <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (sch_pass_valid) begin
      h_s1     <= sch_pass_h;
      r_s1     <= sch_pass_r;
      vbar_s1  <= vbar_masked;
      code_s1  <= code_next;
      ants_s1  <= sch_pass_ants;
      first_s1 <= sch_pass_first;
      last_s1  <= sch_pass_last;
      users_s1 <= sch_pass_users;
      shift_s1 <= {1'b0, sch_pass_s} + {1'b0, sch_pass_eh};
    end
  end

  // two slots per beat, antennas 0 and 1 first
  wire slot_i = valid_s1 || hold_s1;
  wire phase_i = hold_s1;

  reg  valid_s2;
  reg  valid_s3;
  reg  valid_s4;
  reg  valid_s5;
  reg  phase_s2;
  reg  phase_s3;
  reg  phase_s4;
  reg  phase_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      phase_s2 <= 1'b0;
      phase_s3 <= 1'b0;
      phase_s4 <= 1'b0;
      phase_s5 <= 1'b0;
    end else if (flush) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      phase_s2 <= 1'b0;
      phase_s3 <= 1'b0;
      phase_s4 <= 1'b0;
      phase_s5 <= 1'b0;
    end else begin
      valid_s2 <= slot_i;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      phase_s2 <= phase_i;
      phase_s3 <= phase_s2;
      phase_s4 <= phase_s3;
      phase_s5 <= phase_s4;
    end
  end

  // per-slot fields
  reg [PFD_NU*CODE_W-1:0] code_s2;
  reg [PHASE_NA*R_CPLX_W-1:0] r_s2;
  reg [PHASE_NA*R_CPLX_W-1:0] r_s3;
  reg [PHASE_NA*R_CPLX_W-1:0] r_s4;
  reg [PHASE_NA-1:0] ants_s2;
  reg [PHASE_NA-1:0] ants_s3;
  reg [PHASE_NA-1:0] ants_s4;
  reg [TAG_W-1:0] tag_s2;
  reg [TAG_W-1:0] tag_s3;
  reg [TAG_W-1:0] tag_s4;
  reg [TAG_W-1:0] tag_s5;

  always @(posedge clk) begin
    if (slot_i) begin
      code_s2 <= code_s1;
      r_s2    <= phase_i ? r_s1[PHASE_NA*R_CPLX_W+:PHASE_NA*R_CPLX_W] :
          r_s1[0+:PHASE_NA*R_CPLX_W];
      ants_s2 <= phase_i ? ants_s1[PHASE_NA+:PHASE_NA] : ants_s1[0+:PHASE_NA];
      tag_s2  <= {first_s1, last_s1, users_s1, shift_s1};
    end
    if (valid_s2) begin
      r_s3    <= r_s2;
      ants_s3 <= ants_s2;
      tag_s3  <= tag_s2;
    end
    if (valid_s3) begin
      r_s4    <= r_s3;
      ants_s4 <= ants_s3;
      tag_s4  <= tag_s3;
    end
    if (valid_s4) begin
      tag_s5 <= tag_s4;
    end
  end

  // expected spectrum terms
  wire [PHASE_NA*PFD_NU*PSUM_W-1:0] term_re;
  wire [PHASE_NA*PFD_NU*PSUM_W-1:0] term_im;

  generate
    for (ant = 0; ant < PHASE_NA; ant = ant + 1) begin : g_ant
      for (user = 0; user < PFD_NU; user = user + 1) begin : g_user
        localparam integer LOW = H_CPLX_W * (PFD_NA * user + ant);
        localparam integer HIGH = H_CPLX_W * (PFD_NA * user + PHASE_NA + ant);

        wire [H_CPLX_W-1:0] h_sel = phase_i ? h_s1[HIGH+:H_CPLX_W] : h_s1[LOW+:H_CPLX_W];
        wire signed [PFD_EST_W-1:0] h_re = h_sel[0+:PFD_EST_W];
        wire signed [PFD_EST_W-1:0] h_im = h_sel[PFD_EST_W+:PFD_EST_W];
        wire signed [PFD_VS_W-1:0] v_re = vbar_s1[user*V_CPLX_W+:PFD_VS_W];
        wire signed [PFD_VS_W-1:0] v_im = vbar_s1[user*V_CPLX_W+PFD_VS_W+:PFD_VS_W];
        wire signed [PROD_W-1:0] prod_re = h_re * v_re - h_im * v_im;
        wire signed [PROD_W-1:0] prod_im = h_re * v_im + h_im * v_re;

        reg signed [PROD_W-1:0] prod_re_s2;
        reg signed [PROD_W-1:0] prod_im_s2;

        always @(posedge clk) begin
          if (slot_i) begin
            prod_re_s2 <= prod_re;
            prod_im_s2 <= prod_im;
          end
        end

        // rounding shift, ((x << (LEFT_MAX + 1)) >>> m + 1) >> 1 covers both directions
        wire [CODE_W-1:0] code = code_s2[user*CODE_W+:CODE_W];
        wire signed [SCALED_W-1:0] scaled_re = {prod_re_s2, {(LEFT_MAX + 1) {1'b0}}};
        wire signed [SCALED_W-1:0] scaled_im = {prod_im_s2, {(LEFT_MAX + 1) {1'b0}}};
        wire [SCALED_W-1:0] shifted_re = scaled_re >>> code;
        wire [SCALED_W-1:0] shifted_im = scaled_im >>> code;
        wire [TERM_W-1:0] rounded_re = shifted_re[SCALED_W-1:1] +
            {{(TERM_W - 1) {1'b0}}, shifted_re[0]};
        wire [TERM_W-1:0] rounded_im = shifted_im[SCALED_W-1:1] +
            {{(TERM_W - 1) {1'b0}}, shifted_im[0]};

        reg [TERM_W-1:0] term_re_s3;
        reg [TERM_W-1:0] term_im_s3;

        always @(posedge clk) begin
          if (valid_s2) begin
            term_re_s3 <= rounded_re;
            term_im_s3 <= rounded_im;
          end
        end

        assign term_re[(ant*PFD_NU+user)*PSUM_W+:PSUM_W] = {
          {(PSUM_W - TERM_W) {term_re_s3[TERM_W-1]}}, term_re_s3
        };
        assign term_im[(ant*PFD_NU+user)*PSUM_W+:PSUM_W] = {
          {(PSUM_W - TERM_W) {term_im_s3[TERM_W-1]}}, term_im_s3
        };
      end

      // partial sums over two groups of four users
      wire [PSUM_W-1:0] psum_re_low = term_re[(ant*PFD_NU+0)*PSUM_W+:PSUM_W] +
          term_re[(ant*PFD_NU+1)*PSUM_W+:PSUM_W] + term_re[(ant*PFD_NU+2)*PSUM_W+:PSUM_W] +
          term_re[(ant*PFD_NU+3)*PSUM_W+:PSUM_W];
      wire [PSUM_W-1:0] psum_re_high = term_re[(ant*PFD_NU+4)*PSUM_W+:PSUM_W] +
          term_re[(ant*PFD_NU+5)*PSUM_W+:PSUM_W] + term_re[(ant*PFD_NU+6)*PSUM_W+:PSUM_W] +
          term_re[(ant*PFD_NU+7)*PSUM_W+:PSUM_W];
      wire [PSUM_W-1:0] psum_im_low = term_im[(ant*PFD_NU+0)*PSUM_W+:PSUM_W] +
          term_im[(ant*PFD_NU+1)*PSUM_W+:PSUM_W] + term_im[(ant*PFD_NU+2)*PSUM_W+:PSUM_W] +
          term_im[(ant*PFD_NU+3)*PSUM_W+:PSUM_W];
      wire [PSUM_W-1:0] psum_im_high = term_im[(ant*PFD_NU+4)*PSUM_W+:PSUM_W] +
          term_im[(ant*PFD_NU+5)*PSUM_W+:PSUM_W] + term_im[(ant*PFD_NU+6)*PSUM_W+:PSUM_W] +
          term_im[(ant*PFD_NU+7)*PSUM_W+:PSUM_W];

      reg [PSUM_W-1:0] psum_re_low_s4;
      reg [PSUM_W-1:0] psum_re_high_s4;
      reg [PSUM_W-1:0] psum_im_low_s4;
      reg [PSUM_W-1:0] psum_im_high_s4;

      always @(posedge clk) begin
        if (valid_s3) begin
          psum_re_low_s4  <= psum_re_low;
          psum_re_high_s4 <= psum_re_high;
          psum_im_low_s4  <= psum_im_low;
          psum_im_high_s4 <= psum_im_high;
        end
      end

      // residual with saturation
      wire [PFD_R_W-1:0] r_re = r_s4[ant*R_CPLX_W+:PFD_R_W];
      wire [PFD_R_W-1:0] r_im = r_s4[ant*R_CPLX_W+PFD_R_W+:PFD_R_W];
      wire [DIFF_W-1:0] diff_re = {{(DIFF_W - PFD_R_W) {r_re[PFD_R_W-1]}}, r_re} -
          {{(DIFF_W - PSUM_W) {psum_re_low_s4[PSUM_W-1]}}, psum_re_low_s4} -
          {{(DIFF_W - PSUM_W) {psum_re_high_s4[PSUM_W-1]}}, psum_re_high_s4};
      wire [DIFF_W-1:0] diff_im = {{(DIFF_W - PFD_R_W) {r_im[PFD_R_W-1]}}, r_im} -
          {{(DIFF_W - PSUM_W) {psum_im_low_s4[PSUM_W-1]}}, psum_im_low_s4} -
          {{(DIFF_W - PSUM_W) {psum_im_high_s4[PSUM_W-1]}}, psum_im_high_s4};
      wire re_fits = diff_re[DIFF_W-1:PFD_E_W-1] == {(DIFF_W - PFD_E_W + 1) {diff_re[DIFF_W-1]}};
      wire im_fits = diff_im[DIFF_W-1:PFD_E_W-1] == {(DIFF_W - PFD_E_W + 1) {diff_im[DIFF_W-1]}};
      wire [PFD_E_W-1:0] e_re = re_fits ? diff_re[PFD_E_W-1:0] :
          (diff_re[DIFF_W-1] ? E_MIN : E_MAX);
      wire [PFD_E_W-1:0] e_im = im_fits ? diff_im[PFD_E_W-1:0] :
          (diff_im[DIFF_W-1] ? E_MIN : E_MAX);

      reg [E_CPLX_W-1:0] e_s5;
      reg [E_CPLX_W-1:0] e_low_q;

      always @(posedge clk) begin
        if (valid_s4) begin
          e_s5 <= ants_s4[ant] ? {e_im, e_re} : {E_CPLX_W{1'b0}};
        end
        if (valid_s5 && !phase_s5) begin
          e_low_q <= e_s5;
        end
      end

      assign resid_e[ant*E_CPLX_W+:E_CPLX_W] = e_low_q;
      assign resid_e[(PHASE_NA+ant)*E_CPLX_W+:E_CPLX_W] = e_s5;
    end
  endgenerate

  // one residual word per beat, after its second slot
  assign resid_valid = valid_s5 && phase_s5;
  assign resid_first = tag_s5[TAG_W-1];
  assign resid_last  = tag_s5[TAG_W-2];
  assign resid_users = tag_s5[SE_W+:PFD_NU];
  assign resid_shift = tag_s5[SE_W-1:0];

endmodule
