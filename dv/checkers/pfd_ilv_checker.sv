module pfd_ilv_build_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       cancel,
    input logic       dir,
    input logic       read_phase,
    input logic       req_en,
    input logic       req_we,
    input logic [7:0] req_addr,
    input logic       merge_write,
    input logic       merge_read,
    input logic       merge_same,
    input logic [6:0] merge_word
);

  // destination words written since the build started, and the last write
  logic [127:0] written;
  logic         write_d1;
  logic [  7:0] write_addr_d1;
  logic         last_valid;
  logic [  7:0] last_addr;

  wire  [  7:0] merge_addr = {!dir, merge_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written    <= '0;
      write_d1   <= 1'b0;
      last_valid <= 1'b0;
    end else begin
      write_d1      <= req_en && req_we;
      write_addr_d1 <= req_addr;
      if (start || cancel) begin
        written    <= '0;
        last_valid <= 1'b0;
      end else if (req_en && req_we) begin
        written[req_addr[6:0]] <= 1'b1;
        last_valid <= 1'b1;
        last_addr  <= req_addr;
      end
    end
  end

  // the entry's read reached the macro two cycles before its merge
  read_without_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && merge_read |->
      !(write_d1 && write_addr_d1 == merge_addr) && !(req_en && req_we && req_addr == merge_addr))
  else $error("%m: word %0d read with a write to it in flight", $sampled(merge_addr));

  read_only_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && merge_read |-> written[merge_word])
  else $error("%m: word %0d read before the build wrote it", $sampled(merge_addr));

  forward_from_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && merge_same |-> last_valid && last_addr == merge_addr)
  else $error("%m: word %0d forwarded from another word", $sampled(merge_addr));

  first_touch_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_write && !merge_read && !merge_same |-> !written[merge_word])
  else $error("%m: word %0d merged into zeros after a write", $sampled(merge_addr));

  one_access_per_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_en |-> (req_we == read_phase))
  else $error("%m: port access out of its phase");

endmodule

module pfd_ilv_bank_checker (
    input logic clk,
    input logic rst_n,
    input logic own_build,
    input logic own_load,
    input logic own_stream
);

  one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(own_build) + 32'(own_load) + 32'(own_stream) <= 1)
  else $error("%m: two clients on one bank port");

endmodule

module pfd_ilv_stream_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       take,
    input logic       ready,
    input logic       fill_valid,
    input logic       pop,
    input logic [1:0] count,
    input logic       pending,
    input logic [7:0] left
);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> count == 2'd0 && !pending && left == 8'd0)
  else $error("%m: walk started over an unfinished one");

  take_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ready)
  else $error("%m: entry taken with no word held");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> count < 2'd2 || pop)
  else $error("%m: word returned with two words held");

endmodule

module pfd_ilv_perm_checker (
    input logic clk,
    input logic rst_n,
    input logic load_flush,
    input logic build_en,
    input logic build_we
);

  // the load and the builder share the write data of the banks
  one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_flush && build_en && build_we))
  else $error("%m: load and build write in one cycle");

endmodule

bind pfd_ilv_build pfd_ilv_build_checker u_build_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .cancel     (cancel),
    .dir        (dir_q),
    .read_phase (read_phase_q),
    .req_en     (req_en_q),
    .req_we     (req_we_q),
    .req_addr   (req_addr_q),
    .merge_write(e3_write_q),
    .merge_read (e3_read_q),
    .merge_same (e3_same_q),
    .merge_word (e3_word_q)
);

bind pfd_ilv_bank pfd_ilv_bank_checker u_bank_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .own_build (own_build),
    .own_load  (own_load),
    .own_stream(own_stream)
);

bind pfd_ilv_stream pfd_ilv_stream_checker u_stream_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .take      (take),
    .ready     (ready),
    .fill_valid(fill_valid),
    .pop       (pop),
    .count     (count_q),
    .pending   (pending_q),
    .left      (left_q)
);

bind pfd_ilv_perm pfd_ilv_perm_checker u_perm_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .load_flush(load_flush_q),
    .build_en  (build_en),
    .build_we  (build_we)
);
