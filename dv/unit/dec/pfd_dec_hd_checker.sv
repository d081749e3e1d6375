module pfd_dec_hd_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       word_valid,
    input logic       word_mode,
    input logic [1:0] spill_count,
    input logic       done_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // the last two thirds of a 16-QAM word are written before the next window word
  assert property (word_valid |-> spill_count == 2'd0)
  else $error("%m: a window word arrives while a 16-QAM word is still being written");

  assert property (word_valid && word_mode |=> spill_count == 2'd2)
  else $error("%m: a 16-QAM window word does not write three buffer words");

  assert property (spill_count != 2'd0 |-> !done_valid)
  else $error("%m: a block is reported while its last word is still being written");

endmodule

bind pfd_dec_hd pfd_dec_hd_checker u_hd_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush_q),
    .word_valid (word_valid),
    .word_mode  (word_mode),
    .spill_count(spill_count_q),
    .done_valid (done_valid)
);
