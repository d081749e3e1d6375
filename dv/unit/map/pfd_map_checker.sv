module pfd_map_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        sch_ctx_valid,
    input logic        ic_tz_valid,
    input logic        ic_tz_last,
    input logic        map_llr_valid,
    input logic [31:0] map_llr_data,
    input logic        map_llr_last,
    input logic [ 1:0] dec_ext_valid,
    input logic [ 1:0] dec_ext_last,
    input logic [ 1:0] map_sv_valid,
    input logic [ 1:0] map_var_valid,
    input logic [31:0] map_var,
    input logic [31:0] map_sv_peak
);

  `include "pfd_defs.vh"

  localparam int LlrLatency = 3;
  localparam int SoftLatency = 11;
  localparam int VarLatency = 13;
  localparam logic [7:0] Unbalanced = 8'h80;

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !map_llr_valid && map_sv_valid == 2'b00 &&
      map_var_valid == 2'b00)
  else $error("%m: valid output in reset");

  known_valids :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sch_ctx_valid, ic_tz_valid, map_llr_valid, dec_ext_valid, map_sv_valid, map_var_valid}
  ))
  else $error("%m: unknown valid");

  // detector side
  llr_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ic_tz_valid |-> ##LlrLatency map_llr_valid)
  else $error("%m: no metric beat %0d cycles after a detector beat", LlrLatency);

  llr_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) map_llr_valid |-> $past(
      ic_tz_valid, LlrLatency
  ))
  else $error("%m: metric beat without a detector beat");

  llr_last :
  assert property (@(posedge clk) disable iff (!rst_n) map_llr_valid |-> map_llr_last == $past(
      ic_tz_last, LlrLatency
  ))
  else $error("%m: last flag moved");

  llr_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n) map_llr_valid |->
      map_llr_data[7:0] != Unbalanced && map_llr_data[15:8] != Unbalanced &&
      map_llr_data[23:16] != Unbalanced && map_llr_data[31:24] != Unbalanced)
  else $error("%m: metric value -128, saturation is not symmetric");

  // from the cycle after the flush takes hold, no output until new input
  logic llr_quiet;
  logic soft_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_quiet  <= 1'b0;
      soft_quiet <= 1'b0;
    end else begin
      if (flush) llr_quiet <= 1'b1;
      else if (ic_tz_valid) llr_quiet <= 1'b0;
      if (flush) soft_quiet <= 1'b1;
      else if (dec_ext_valid != 2'b00) soft_quiet <= 1'b0;
    end
  end

  llr_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) llr_quiet |-> !map_llr_valid)
  else $error("%m: metric beat after a flush before a detector beat");

  soft_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_quiet |-> map_sv_valid == 2'b00 && map_var_valid == 2'b00)
  else $error("%m: soft value or variance after a flush before a decoder beat");

  // decoder side, per lane
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    soft_latency :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      dec_ext_valid[lane] |-> ##SoftLatency map_sv_valid[lane])
    else $error("%m: no soft value %0d cycles after a decoder beat", SoftLatency);

    soft_from_beat :
    assert property (@(posedge clk) disable iff (!rst_n) map_sv_valid[lane] |-> $past(
        dec_ext_valid[lane], SoftLatency
    ))
    else $error("%m: soft value without a decoder beat");

    var_latency :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      dec_ext_valid[lane] && dec_ext_last[lane] |-> ##VarLatency map_var_valid[lane])
    else $error("%m: no variance %0d cycles after a last beat", VarLatency);

    var_from_last :
    assert property (@(posedge clk) disable iff (!rst_n) map_var_valid[lane] |-> $past(
        dec_ext_valid[lane] && dec_ext_last[lane], VarLatency
    ))
    else $error("%m: variance without a last beat");

    var_within_es :
    assert property (@(posedge clk) disable iff (!rst_n)
      map_var_valid[lane] |-> map_var[16*lane+:16] <= 16'(PFD_VAR_ONE))
    else $error("%m: variance above Es");

    peak_within_one :
    assert property (@(posedge clk) disable iff (!rst_n)
      map_var_valid[lane] |-> map_sv_peak[16*lane+:16] <= 16'(1 << PFD_SV_FRAC))
    else $error("%m: soft-value peak above 1.0");
  end

endmodule

module pfd_map_ctx_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic valid_s3,
    input logic tag_ready,
    input logic tag_valid,
    input logic recip_valid
);

  tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> tag_ready)
  else $error("%m: context tag queue full");

  // the flush pops the tag FIFO, which has no clear of its own
  tags_empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flush) |-> !tag_valid)
  else $error("%m: context tags left after a flush");

  tag_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> tag_valid)
  else $error("%m: reciprocal without its context tag");

endmodule

module pfd_map_soft_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         ext_valid,
    input logic         ext_mode,
    input logic [159:0] ext_app,
    input logic         qam_valid,
    input logic         valid_out,
    input logic         mode_out
);

  function automatic bit has_zero(input logic [159:0] values);
    for (int code = 0; code < 16; code++) begin
      if (values[10*code+:10] == 10'd0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the decoder gives its best code symbol the value zero, which keeps S within its range
  best_symbol_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ext_valid && ext_mode |-> has_zero(ext_app))
  else $error("%m: 16-QAM beat without an a posteriori value of zero");

  pipelines_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) qam_valid == (valid_out && mode_out))
  else $error("%m: 16-QAM pipeline out of step with the tag line");

  qam_beat_cover :
  cover property (@(posedge clk) disable iff (!rst_n) qam_valid ##1 valid_out && !mode_out);

endmodule

bind pfd_map pfd_map_checker u_map_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush_q),
    .sch_ctx_valid(sch_ctx_valid),
    .ic_tz_valid  (ic_tz_valid),
    .ic_tz_last   (ic_tz_last),
    .map_llr_valid(map_llr_valid),
    .map_llr_data (map_llr_data),
    .map_llr_last (map_llr_last),
    .dec_ext_valid(dec_ext_valid),
    .dec_ext_last (dec_ext_last),
    .map_sv_valid (map_sv_valid),
    .map_var_valid(map_var_valid),
    .map_var      (map_var),
    .map_sv_peak  (map_sv_peak)
);

bind pfd_map_ctx pfd_map_ctx_checker u_ctx_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .valid_s3   (valid_s3),
    .tag_ready  (tag_ready),
    .tag_valid  (tag_valid),
    .recip_valid(recip_valid)
);

bind pfd_map_soft pfd_map_soft_checker u_soft_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .ext_valid(ext_valid),
    .ext_mode (ctx_mode[ext_user]),
    .ext_app  (ext_app),
    .qam_valid(qam_valid),
    .valid_out(valid_out),
    .mode_out (mode_out)
);
