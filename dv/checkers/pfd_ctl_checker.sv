module pfd_ctl_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic        rvalid,
    input logic        rready,
    input logic [ 1:0] rresp,
    input logic [31:0] rdata,
    input logic        status_tvalid,
    input logic        status_tready,
    input logic [31:0] status_tdata,
    input logic        status_tlast,
    input logic        irq,
    input logic        push_accept,
    input logic [ 7:0] push_tag,
    input logic [15:0] push_block,
    input logic [ 4:0] queue_count,
    input logic        job_valid,
    input logic        job_take,
    input logic        retire_valid,
    input logic        perm_busy,
    input logic        perm_rebuild,
    input logic [ 3:0] build_bank
);

  localparam int QueueDepth = 16;
  localparam int RecordBeats = 4;

  // a reset that starts low has no edge in a two-state start, so it takes hold at the first clock edge
  bit clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  // transfer counts; only their differences matter, so they may wrap
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;
  int unsigned push_count;
  int unsigned record_count;
  int unsigned take_count;
  int unsigned retire_count;
  int unsigned beat;

  logic [7:0] pushed_tag[QueueDepth];
  logic [15:0] pushed_block[QueueDepth];

  wire aw_take = awvalid && awready;
  wire w_take = wvalid && wready;
  wire b_take = bvalid && bready;
  wire ar_take = arvalid && arready;
  wire r_take = rvalid && rready;
  wire beat_take = status_tvalid && status_tready;
  wire record_start = beat_take && beat == 0;
  wire record_end = beat_take && status_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      ar_count <= 0;
      r_count <= 0;
      push_count <= 0;
      record_count <= 0;
      take_count <= 0;
      retire_count <= 0;
      beat <= 0;
    end else begin
      aw_count <= aw_count + 32'(aw_take);
      w_count <= w_count + 32'(w_take);
      b_count <= b_count + 32'(b_take);
      ar_count <= ar_count + 32'(ar_take);
      r_count <= r_count + 32'(r_take);
      take_count <= take_count + 32'(job_take);
      retire_count <= retire_count + 32'(retire_valid);
      if (push_accept) begin
        pushed_tag[push_count%QueueDepth] <= push_tag;
        pushed_block[push_count%QueueDepth] <= push_block;
        push_count <= push_count + 1;
      end
      if (beat_take) begin
        beat <= status_tlast ? 0 : beat + 1;
      end
      if (record_end) begin
        record_count <= record_count + 1;
      end
    end
  end

  // reset
  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n
      |-> !awready && !wready && !arready && !bvalid && !rvalid && !status_tvalid && !irq)
  else $error("%m: ready, valid or irq asserted in reset");

  known_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {aw_take, w_take, b_take, ar_take, r_take, beat_take, push_accept}
  ))
  else $error("%m: unknown handshake");

  // AXI4-Lite, one write and one read outstanding
  write_response_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("%m: write response changed while stalled");

  read_response_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rresp
  ) && $stable(
      rdata
  ))
  else $error("%m: read response changed while stalled");

  response_after_address_and_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_count - b_count == 1 && w_count - b_count == 1)
  else $error("%m: write response without its address and data");

  one_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - b_count <= 1 && w_count - b_count <= 1)
  else $error("%m: second write accepted before the response");

  response_after_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count - r_count == 1)
  else $error("%m: read data without its address");

  one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1)
  else $error("%m: second read accepted before the data");

  legal_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!bvalid || bresp inside {2'b00, 2'b10}) && (!rvalid || rresp inside {2'b00, 2'b10}))
  else $error("%m: response other than OKAY or SLVERR");

  // status records: four beats, held while stalled, one per accepted push in push order
  status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_tvalid && !status_tready |=> status_tvalid && $stable(
      status_tdata
  ) && $stable(
      status_tlast
  ))
  else $error("%m: status beat changed while stalled");

  status_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_tvalid |-> status_tlast == (beat == RecordBeats - 1))
  else $error("%m: tlast on beat %0d", $sampled(beat));

  record_has_push :
  assert property (@(posedge clk) disable iff (!rst_n) record_start |-> push_count != record_count)
  else $error("%m: status record without a pushed job");

  record_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_start |-> status_tdata[7:0] == pushed_tag[record_count%QueueDepth]
      && status_tdata[31:16] == pushed_block[record_count%QueueDepth])
  else
    $error(
        "%m: record %0d has tag %h block %h, pushed tag %h block %h",
        $sampled(
            record_count
        ),
        $sampled(
            status_tdata[7:0]
        ),
        $sampled(
            status_tdata[31:16]
        ),
        $sampled(
            pushed_tag[record_count%QueueDepth]
        ),
        $sampled(
            pushed_block[record_count%QueueDepth]
        )
    );

  queue_holds_unreported_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count == 5'(push_count - record_count))
  else
    $error(
        "%m: queue holds %0d jobs, %0d pushed and %0d reported",
        $sampled(
            queue_count
        ),
        $sampled(
            push_count
        ),
        $sampled(
            record_count
        )
    );

  queue_never_over_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_count - record_count <= QueueDepth && queue_count <= QueueDepth)
  else $error("%m: queue over %0d jobs", QueueDepth);

  // presentation to pfd_sch
  take_only_presented :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> job_valid)
  else $error("%m: pfd_sch took a job that was not presented");

  retire_only_taken :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> take_count != retire_count)
  else $error("%m: retirement without a taken job");

  // builder status shown in STATUS
  build_bank_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !perm_busy && !perm_rebuild |-> build_bank == '0)
  else $error("%m: build bank %0d with no build or rebuild", $sampled(build_bank));

endmodule

bind pfd_ctl pfd_ctl_checker u_ctl_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (s_axi_awvalid),
    .awready      (s_axi_awready),
    .wvalid       (s_axi_wvalid),
    .wready       (s_axi_wready),
    .bvalid       (s_axi_bvalid),
    .bready       (s_axi_bready),
    .bresp        (s_axi_bresp),
    .arvalid      (s_axi_arvalid),
    .arready      (s_axi_arready),
    .rvalid       (s_axi_rvalid),
    .rready       (s_axi_rready),
    .rresp        (s_axi_rresp),
    .rdata        (s_axi_rdata),
    .status_tvalid(m_axis_status_tvalid),
    .status_tready(m_axis_status_tready),
    .status_tdata (m_axis_status_tdata),
    .status_tlast (m_axis_status_tlast),
    .irq          (irq),
    .push_accept  (push_valid),
    .push_tag     (push_desc[7:0]),
    .push_block   (push_desc[23:8]),
    .queue_count  (queue_count),
    .job_valid    (ctl_job_valid),
    .job_take     (sch_job_take),
    .retire_valid (sch_retire_valid),
    .perm_busy    (ilv_perm_busy),
    .perm_rebuild (ilv_perm_rebuild),
    .build_bank   (ilv_build_bank)
);
