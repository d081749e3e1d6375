module pfd_map_soft (
    clk,
    rst_n,
    ext_valid,
    ext_step,
    ext_data,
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
  localparam integer MAG_W = PFD_LLR_W;
  localparam integer COMPONENT_W = PFD_SV_FRAC;
  localparam integer TERM_W = PFD_VAR_W - 1;
  localparam integer ACC_W = TERM_W + PFD_LOG2N + 2;
  localparam integer ROUND_BITS = PFD_LOG2N;
  localparam integer QUOTIENT_W = ACC_W - ROUND_BITS;
  localparam [QUOTIENT_W-1:0] VAR_LIMIT = PFD_VAR_ONE[QUOTIENT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ext_valid;
  input wire [STEP_W-1:0] ext_step;
  input wire [BITS*PFD_LLR_W-1:0] ext_data;
  input wire [USER_W-1:0] ext_user;
  input wire ext_last;
  output wire sv_valid;
  output wire [STEP_W-1:0] sv_step;
  output wire [BITS*PFD_SV_W-1:0] sv_data;
  output wire var_valid;
  output wire [USER_W-1:0] var_user;
  output wire [PFD_VAR_W-1:0] var_value;
  output wire [PFD_SV_W-1:0] sv_peak;

  // extrinsic capture
  reg valid_s1;
  reg [STEP_W-1:0] step_s1;
  reg [BITS*PFD_LLR_W-1:0] data_s1;
  reg [USER_W-1:0] user_s1;
  reg last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= ext_valid;
    end
  end

  always @(posedge clk) begin
    if (ext_valid) begin
      step_s1 <= ext_step;
      data_s1 <= ext_data;
      user_s1 <= ext_user;
      last_s1 <= ext_last;
    end
  end

  // table lookup by magnitude, sign applied to the component
  wire [BITS*PFD_SV_W-1:0] component_word;
  wire [BITS*TERM_W-1:0] term_word;
  wire [BITS*COMPONENT_W-1:0] magnitude_word;

  genvar index;

  generate
    for (index = 0; index < BITS; index = index + 1) begin : g_bit
      wire [PFD_LLR_W-1:0] extrinsic = data_s1[index*PFD_LLR_W+:PFD_LLR_W];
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

  reg valid_s2;
  reg [STEP_W-1:0] step_s2;
  reg [BITS*PFD_SV_W-1:0] component_s2;
  reg [BITS*TERM_W-1:0] term_s2;
  reg [COMPONENT_W-1:0] magnitude_s2;
  reg [USER_W-1:0] user_s2;
  reg last_s2;

  wire [COMPONENT_W-1:0] magnitude0 = magnitude_word[0+:COMPONENT_W];
  wire [COMPONENT_W-1:0] magnitude1 = magnitude_word[COMPONENT_W+:COMPONENT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      step_s2      <= step_s1;
      component_s2 <= component_word;
      term_s2      <= term_word;
      magnitude_s2 <= (magnitude0 > magnitude1) ? magnitude0 : magnitude1;
      user_s2      <= user_s1;
      last_s2      <= last_s1;
    end
  end

  // variance sum and peak over the block, restarted after each last beat
  reg fresh_q;
  reg final_q;
  reg [ACC_W-1:0] acc_q;
  reg [COMPONENT_W-1:0] peak_q;
  reg [USER_W-1:0] user_q;

  wire [ACC_W-1:0] acc_base = fresh_q ? {ACC_W{1'b0}} : acc_q;
  wire [COMPONENT_W-1:0] peak_base = fresh_q ? {COMPONENT_W{1'b0}} : peak_q;
  wire [ACC_W-1:0] acc_next = acc_base +
      {{(ACC_W - TERM_W) {1'b0}}, term_s2[0+:TERM_W]} +
      {{(ACC_W - TERM_W) {1'b0}}, term_s2[TERM_W+:TERM_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
      final_q <= 1'b0;
      acc_q   <= {ACC_W{1'b0}};
      peak_q  <= {COMPONENT_W{1'b0}};
      user_q  <= {USER_W{1'b0}};
    end else begin
      final_q <= valid_s2 && last_s2;
      if (valid_s2) begin
        fresh_q <= last_s2;
        acc_q   <= acc_next;
        peak_q  <= (magnitude_s2 > peak_base) ? magnitude_s2 : peak_base;
        user_q  <= user_s2;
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
    end else begin
      var_valid_q <= final_q;
      if (final_q) begin
        var_user_q <= user_q;
        var_q      <= (quotient > {1'b0, VAR_LIMIT}) ? VAR_LIMIT[PFD_VAR_W-1:0] :
            quotient[PFD_VAR_W-1:0];
        peak_out_q <= {{(PFD_SV_W - COMPONENT_W) {1'b0}}, peak_q};
      end
    end
  end

  assign sv_valid  = valid_s2;
  assign sv_step   = step_s2;
  assign sv_data   = component_s2;
  assign var_valid = var_valid_q;
  assign var_user  = var_user_q;
  assign var_value = var_q;
  assign sv_peak   = peak_out_q;

endmodule
