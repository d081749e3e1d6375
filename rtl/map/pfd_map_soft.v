module pfd_map_soft (
    clk,
    rst_n,
    flush,
    ctx_mode,
    ctx_soft_scale,
    ext_valid,
    ext_step,
    ext_data,
    ext_app,
    ext_user,
    ext_last,
    sv_valid,
    sv_step,
    sv_data,
    var_valid,
    var_user,
    var_value,
    sv_peak
);

  `include "pfd_defs.vh"

  localparam integer STEP_W = PFD_LOG2N;
  localparam integer USER_W = 3;
  localparam integer BITS = 2;
  localparam integer CODES = 16;
  localparam integer APP_W = 10;
  localparam integer MAG_W = PFD_LLR_W;
  localparam integer COMPONENT_W = PFD_SV_FRAC;
  localparam integer TERM_W = PFD_VAR_W - 1;
  localparam integer QAM_MAG_W = PFD_SV_W - 1;
  localparam integer ACC_W = TERM_W + PFD_LOG2N + 2;
  localparam integer ROUND_BITS = PFD_LOG2N;
  localparam integer QUOTIENT_W = ACC_W - ROUND_BITS;
  localparam [QUOTIENT_W-1:0] VAR_LIMIT = PFD_VAR_ONE[QUOTIENT_W-1:0];

  // the QPSK values wait in the tag line for the 16-QAM pipeline, so both modes have one latency
  localparam integer QAM_LATENCY = 10;
  localparam integer DELAY = QAM_LATENCY - 1;
  localparam integer TAG_W = STEP_W + USER_W + 2 + BITS * PFD_LLR_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [PFD_NU-1:0] ctx_mode;
  input wire [PFD_NU*PFD_BS_W-1:0] ctx_soft_scale;
  input wire ext_valid;
  input wire [STEP_W-1:0] ext_step;
  input wire [BITS*PFD_LLR_W-1:0] ext_data;
  input wire [CODES*APP_W-1:0] ext_app;
  input wire [USER_W-1:0] ext_user;
  input wire ext_last;
  output wire sv_valid;
  output wire [STEP_W-1:0] sv_step;
  output wire [BITS*PFD_SV_W-1:0] sv_data;
  output wire var_valid;
  output wire [USER_W-1:0] var_user;
  output wire [PFD_VAR_W-1:0] var_value;
  output wire [PFD_SV_W-1:0] sv_peak;

  // decoder output capture with the user's mode and soft-symbol scale
  reg valid_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [CODES*APP_W-1:0] app_s1;
  reg [PFD_BS_W-1:0] scale_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= ext_valid;
    end
  end

  always @(posedge clk) begin
    if (ext_valid) begin
      tag_s1   <= {ext_step, ext_user, ext_last, ctx_mode[ext_user], ext_data};
      app_s1   <= ext_app;
      scale_s1 <= ctx_soft_scale[ext_user*PFD_BS_W+:PFD_BS_W];
    end
  end

  wire mode_s1 = tag_s1[BITS*PFD_LLR_W];

  // 16-QAM soft symbol and variance term
  wire qam_valid;
  wire [PFD_SV_W-1:0] qam_re;
  wire [PFD_SV_W-1:0] qam_im;
  wire [PFD_SV_W-1:0] qam_term;
  wire [QAM_MAG_W-1:0] qam_magnitude;

  pfd_map_qam u_qam (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .in_valid     (valid_s1 && mode_s1),
      .in_app       (app_s1),
      .in_scale     (scale_s1),
      .out_valid    (qam_valid),
      .out_re       (qam_re),
      .out_im       (qam_im),
      .out_term     (qam_term),
      .out_magnitude(qam_magnitude)
  );

  wire unused_qam_valid = qam_valid;

  // tag line up to the stage before the outputs
  reg [DELAY-1:0] valid_line;
  reg [TAG_W-1:0] tag_line[0:DELAY-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= {DELAY{1'b0}};
    end else if (flush) begin
      valid_line <= {DELAY{1'b0}};
    end else begin
      valid_line <= {valid_line[DELAY-2:0], valid_s1};
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      tag_line[0] <= tag_s1;
    end
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      if (valid_line[stage-1]) begin
        tag_line[stage] <= tag_line[stage-1];
      end
    end
  end

  wire valid_late = valid_line[DELAY-1];
  wire [TAG_W-1:0] tag_late = tag_line[DELAY-1];

  // QPSK: table lookup by magnitude, sign applied to the component
  wire [BITS*PFD_SV_W-1:0] component_word;
  wire [BITS*TERM_W-1:0] term_word;
  wire [BITS*COMPONENT_W-1:0] magnitude_word;

  genvar index;

  generate
    for (index = 0; index < BITS; index = index + 1) begin : g_bit
      wire [PFD_LLR_W-1:0] extrinsic = tag_late[index*PFD_LLR_W+:PFD_LLR_W];
      wire negative = extrinsic[PFD_LLR_W-1];
      wire [MAG_W-1:0] magnitude = negative ? (~extrinsic + 1'b1) : extrinsic;
      wire [COMPONENT_W-1:0] component;
      wire [TERM_W-1:0] term;
      wire [PFD_SV_W-1:0] component_wide = {{(PFD_SV_W - COMPONENT_W) {1'b0}}, component};

      pfd_map_soft_table u_table (
          .magnitude(magnitude),
          .component(component),
          .variance (term)
      );

      assign component_word[index*PFD_SV_W+:PFD_SV_W] = negative ? (~component_wide + 1'b1) :
          component_wide;
      assign term_word[index*TERM_W+:TERM_W] = term;
      assign magnitude_word[index*COMPONENT_W+:COMPONENT_W] = component;
    end
  endgenerate

  wire [COMPONENT_W-1:0] magnitude0 = magnitude_word[0+:COMPONENT_W];
  wire [COMPONENT_W-1:0] magnitude1 = magnitude_word[COMPONENT_W+:COMPONENT_W];

  reg valid_out;
  reg [STEP_W-1:0] step_out;
  reg [USER_W-1:0] user_out;
  reg last_out;
  reg mode_out;
  reg [BITS*PFD_SV_W-1:0] component_out;
  reg [BITS*TERM_W-1:0] term_out;
  reg [COMPONENT_W-1:0] magnitude_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_out <= 1'b0;
    end else if (flush) begin
      valid_out <= 1'b0;
    end else begin
      valid_out <= valid_late;
    end
  end

  always @(posedge clk) begin
    if (valid_late) begin
      step_out      <= tag_late[TAG_W-1-:STEP_W];
      user_out      <= tag_late[BITS*PFD_LLR_W+2+:USER_W];
      last_out      <= tag_late[BITS*PFD_LLR_W+1];
      mode_out      <= tag_late[BITS*PFD_LLR_W];
      component_out <= component_word;
      term_out      <= term_word;
      magnitude_out <= (magnitude0 > magnitude1) ? magnitude0 : magnitude1;
    end
  end

  // soft value, variance terms and magnitude of the beat in either mode
  wire [BITS*PFD_SV_W-1:0] soft_word = mode_out ? {qam_im, qam_re} : component_out;
  wire [PFD_SV_W-1:0] term_first = mode_out ? qam_term :
      {{(PFD_SV_W - TERM_W) {1'b0}}, term_out[0+:TERM_W]};
  wire [TERM_W-1:0] term_second = mode_out ? {TERM_W{1'b0}} : term_out[TERM_W+:TERM_W];
  wire [QAM_MAG_W-1:0] beat_magnitude = mode_out ? qam_magnitude :
      {{(QAM_MAG_W - COMPONENT_W) {1'b0}}, magnitude_out};

  // variance sum and peak over the block, restarted after each last beat
  reg fresh_q;
  reg final_q;
  reg [ACC_W-1:0] acc_q;
  reg [QAM_MAG_W-1:0] peak_q;
  reg [USER_W-1:0] user_q;

  wire [ACC_W-1:0] acc_base = fresh_q ? {ACC_W{1'b0}} : acc_q;
  wire [QAM_MAG_W-1:0] peak_base = fresh_q ? {QAM_MAG_W{1'b0}} : peak_q;
  wire [ACC_W-1:0] acc_next = acc_base + {{(ACC_W - PFD_SV_W) {1'b0}}, term_first} +
      {{(ACC_W - TERM_W) {1'b0}}, term_second};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      final_q <= 1'b0;
      acc_q   <= {ACC_W{1'b0}};
      peak_q  <= {QAM_MAG_W{1'b0}};
      user_q  <= {USER_W{1'b0}};
    end else if (flush) begin
      fresh_q <= 1'b1;
      final_q <= 1'b0;
      acc_q   <= {ACC_W{1'b0}};
      peak_q  <= {QAM_MAG_W{1'b0}};
      user_q  <= {USER_W{1'b0}};
    end else begin
      final_q <= valid_out && last_out;
      if (valid_out) begin
        fresh_q <= last_out;
        acc_q   <= acc_next;
        peak_q  <= (beat_magnitude > peak_base) ? beat_magnitude : peak_base;
        user_q  <= user_out;
      end
    end
  end

  // variance of the block
  wire [QUOTIENT_W:0] quotient = {1'b0, acc_q[ACC_W-1:ROUND_BITS]} +
      {{QUOTIENT_W{1'b0}}, acc_q[ROUND_BITS-1]};
  wire [ROUND_BITS-2:0] unused_fraction = acc_q[ROUND_BITS-2:0];

  reg var_valid_q;
  reg [USER_W-1:0] var_user_q;
  reg [PFD_VAR_W-1:0] var_q;
  reg [PFD_SV_W-1:0] peak_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_valid_q <= 1'b0;
      var_user_q  <= {USER_W{1'b0}};
      var_q       <= {PFD_VAR_W{1'b0}};
      peak_out_q  <= {PFD_SV_W{1'b0}};
    end else if (flush) begin
      var_valid_q <= 1'b0;
      var_user_q  <= {USER_W{1'b0}};
      var_q       <= {PFD_VAR_W{1'b0}};
      peak_out_q  <= {PFD_SV_W{1'b0}};
    end else begin
      var_valid_q <= final_q;
      if (final_q) begin
        var_user_q <= user_q;
        var_q      <= (quotient > {1'b0, VAR_LIMIT}) ? VAR_LIMIT[PFD_VAR_W-1:0] :
            quotient[PFD_VAR_W-1:0];
        peak_out_q <= {{(PFD_SV_W - QAM_MAG_W) {1'b0}}, peak_q};
      end
    end
  end

  assign sv_valid  = valid_out;
  assign sv_step   = step_out;
  assign sv_data   = soft_word;
  assign var_valid = var_valid_q;
  assign var_user  = var_user_q;
  assign var_value = var_q;
  assign sv_peak   = peak_out_q;

endmodule
