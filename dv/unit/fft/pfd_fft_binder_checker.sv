module pfd_fft_binder_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       bind_valid,
    input logic       release_valid,
    input logic       stop_valid,
    input logic       release_slot,
    input logic [1:0] entry_valid,
    input logic [1:0] entry_slot,
    input logic       head_complete,
    input logic [1:0] slot_pending_0,
    input logic [1:0] slot_pending_1,
    input logic [3:0] done,
    input logic [3:0] job_valid
);

  known_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bind_valid, release_valid, stop_valid, done}
  ))
  else $error("%m: unknown bind, release, stop or done");

  list_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> !(&entry_valid) || head_complete)
  else $error("%m: job announced while two jobs wait for their blocks");

  distinct_slots :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_valid |-> entry_slot[0] != entry_slot[1])
  else $error("%m: two waiting jobs name the same slot");

  release_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (release_slot ? slot_pending_1 : slot_pending_0) != 2'd0)
  else $error("%m: release of slot %0d that holds no reported job", $sampled(release_slot));

  pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) slot_pending_0 <= 2'd2 && slot_pending_1 <= 2'd2)
  else $error("%m: slot held by more than two jobs");

  done_for_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) (done & ~job_valid) == 4'd0)
  else $error("%m: framer finished without a job");

endmodule

bind pfd_fft_binder pfd_fft_binder_checker u_binder_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .bind_valid    (bind_valid),
    .release_valid (release_valid),
    .stop_valid    (stop_valid),
    .release_slot  (release_slot),
    .entry_valid   (entry_valid),
    .entry_slot    (entry_slot),
    .head_complete (head_complete),
    .slot_pending_0(slot_pending[0]),
    .slot_pending_1(slot_pending[1]),
    .done          (done),
    .job_valid     (job_valid)
);
