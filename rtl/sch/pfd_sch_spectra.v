module pfd_sch_spectra (
    clk,
    rst_n,
    clear,
    fwd_push,
    fwd_push_stream,
    fft_fwd_valid,
    fft_fwd_addr,
    fft_fwd_data,
    fft_fwd_last,
    r_complete,
    pass_start,
    pass_users,
    pass_ants,
    pass_fb,
    pass_eslot,
    pass_busy,
    est_rd_en,
    est_rd_slot,
    est_rd_addr,
    est_rd_h,
    sch_pass_valid,
    sch_pass_pos,
    sch_pass_first,
    sch_pass_last,
    sch_pass_h,
    sch_pass_r,
    sch_pass_vbar,
    perr
);

  `include "pfd_defs.vh"

  localparam integer POS_W = PFD_LOG2N;
  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer SAMPLE_W = 2 * PFD_SAMPLE_W;
  localparam integer EST_DATA_W = 2 * PFD_EST_W;

  // R and Vbar hold four positions a word
  localparam integer STREAMS = PFD_NA + PFD_NU;
  localparam integer STREAM_W = 4;
  localparam integer QUAD_W = 4 * SAMPLE_W;
  localparam integer QUAD_DEPTH = PFD_N / 4;
  localparam integer QUAD_ADDR_W = PFD_LOG2N - 2;
  localparam integer FWD_QUEUE = 4;

  localparam [POS_W-1:0] LAST_POS = {POS_W{1'b1}};
  localparam [QUAD_ADDR_W-1:0] LAST_QUAD = {QUAD_ADDR_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire fwd_push;
  input wire [STREAM_W-1:0] fwd_push_stream;
  input wire fft_fwd_valid;
  input wire [BEAT_W-1:0] fft_fwd_addr;
  input wire [PFD_PAIR_W-1:0] fft_fwd_data;
  input wire fft_fwd_last;
  output wire [PFD_NA-1:0] r_complete;
  input wire pass_start;
  input wire [PFD_NU-1:0] pass_users;
  input wire [PFD_NA-1:0] pass_ants;
  input wire [PFD_NU-1:0] pass_fb;
  input wire pass_eslot;
  output wire pass_busy;
  output wire est_rd_en;
  output wire est_rd_slot;
  output wire [POS_W-1:0] est_rd_addr;
  input wire [PFD_H_BUS_W-1:0] est_rd_h;
  output reg sch_pass_valid;
  output reg [POS_W-1:0] sch_pass_pos;
  output reg sch_pass_first;
  output reg sch_pass_last;
  output reg [PFD_H_BUS_W-1:0] sch_pass_h;
  output reg [PFD_R_BUS_W-1:0] sch_pass_r;
  output reg [PFD_VBAR_BUS_W-1:0] sch_pass_vbar;
  output wire perr;

  // forward engine destinations, one per started transform. A flush pops one a cycle, and no
  // transform is started while it lasts.
  wire fwd_queue_ready;
  wire fwd_queue_valid;
  wire [STREAM_W-1:0] fwd_stream;
  wire [$clog2(FWD_QUEUE):0] fwd_queue_count;

  pfd_fifo #(
      .DEPTH(FWD_QUEUE),
      .WIDTH(STREAM_W)
  ) u_fwd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwd_push),
      .in_ready (fwd_queue_ready),
      .in_data  (fwd_push_stream),
      .out_valid(fwd_queue_valid),
      .out_ready((fft_fwd_valid && fft_fwd_last) || clear),
      .out_data (fwd_stream),
      .count    (fwd_queue_count)
  );

  // forward output words, written one cycle later unless the pass reads then
  reg [PFD_PAIR_W-1:0] fwd_even_q;
  reg pend_valid_q;
  reg [STREAM_W-1:0] pend_stream_q;
  reg [QUAD_ADDR_W-1:0] pend_word_q;
  reg [QUAD_W-1:0] pend_data_q;
  reg [STREAMS-1:0] complete_q;
  reg [STREAM_W-1:0] written_stream_q;
  reg [QUAD_ADDR_W:0] written_count_q;

  wire pass_word_read;
  wire write_now = pend_valid_q && !pass_word_read;

  always @(posedge clk) begin
    if (fft_fwd_valid && !fft_fwd_addr[0]) begin
      fwd_even_q <= fft_fwd_data;
    end
    if (fft_fwd_valid && fft_fwd_addr[0]) begin
      pend_stream_q <= fwd_stream;
      pend_word_q   <= fft_fwd_addr[BEAT_W-1:1];
      pend_data_q   <= {fft_fwd_data, fwd_even_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q     <= 1'b0;
      complete_q       <= {STREAMS{1'b0}};
      written_stream_q <= {STREAM_W{1'b0}};
      written_count_q  <= {(QUAD_ADDR_W + 1) {1'b0}};
    end else if (clear) begin
      pend_valid_q     <= 1'b0;
      complete_q       <= {STREAMS{1'b0}};
      written_stream_q <= {STREAM_W{1'b0}};
      written_count_q  <= {(QUAD_ADDR_W + 1) {1'b0}};
    end else begin
      if (fft_fwd_valid && fft_fwd_addr[0]) begin
        pend_valid_q <= 1'b1;
      end else if (write_now) begin
        pend_valid_q <= 1'b0;
      end

      if (write_now) begin
        written_stream_q <= pend_stream_q;
        written_count_q  <= {1'b0, pend_word_q} + 1'b1;
        if (pend_word_q == LAST_QUAD) begin
          complete_q[pend_stream_q] <= 1'b1;
        end
      end else if (fwd_push && (written_stream_q == fwd_push_stream)) begin
        written_count_q <= {(QUAD_ADDR_W + 1) {1'b0}};
      end
      if (fwd_push) begin
        complete_q[fwd_push_stream] <= 1'b0;
      end
    end
  end

  // pass sequencing, one position every 2 cycles behind the writer
  reg pass_busy_q;
  reg pass_gap_q;
  reg [POS_W-1:0] pass_pos_q;
  reg [PFD_NU-1:0] pass_users_q;
  reg [PFD_NA-1:0] pass_ants_q;
  reg [PFD_NU-1:0] pass_fb_q;
  reg pass_eslot_q;

  wire [STREAMS-1:0] needed = {pass_fb_q, pass_ants_q};
  wire [QUAD_ADDR_W-1:0] pass_word = pass_pos_q[POS_W-1:2];
  wire new_word = (pass_pos_q[1:0] == 2'd0);
  reg [STREAMS-1:0] stream_ready;
  integer stream;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      stream_ready[stream] = complete_q[stream] ||
          ((written_stream_q == stream[STREAM_W-1:0]) && (written_count_q > {1'b0, pass_word}));
    end
  end

  wire guard_ok = !new_word || ((needed & ~stream_ready) == {STREAMS{1'b0}});
  wire pass_issue = pass_busy_q && !pass_gap_q && guard_ok && !clear;
  assign pass_word_read = pass_issue && new_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_busy_q  <= 1'b0;
      pass_gap_q   <= 1'b0;
      pass_pos_q   <= {POS_W{1'b0}};
      pass_users_q <= {PFD_NU{1'b0}};
      pass_ants_q  <= {PFD_NA{1'b0}};
      pass_fb_q    <= {PFD_NU{1'b0}};
      pass_eslot_q <= 1'b0;
    end else if (clear) begin
      pass_busy_q <= 1'b0;
      pass_gap_q  <= 1'b0;
      pass_pos_q  <= {POS_W{1'b0}};
    end else begin
      if (pass_start) begin
        pass_busy_q  <= 1'b1;
        pass_gap_q   <= 1'b0;
        pass_pos_q   <= {POS_W{1'b0}};
        pass_users_q <= pass_users;
        pass_ants_q  <= pass_ants;
        pass_fb_q    <= pass_fb;
        pass_eslot_q <= pass_eslot;
      end else begin
        pass_gap_q <= pass_issue;
        if (pass_issue) begin
          pass_pos_q <= pass_pos_q + 1'b1;
          if (pass_pos_q == LAST_POS) begin
            pass_busy_q <= 1'b0;
          end
        end
      end
    end
  end

  // R and Vbar buffers, one per antenna and per user
  wire [ QUAD_W-1:0] quad_rdata[0:STREAMS-1];
  wire [STREAMS-1:0] quad_perr;

  genvar index;
  generate
    for (index = 0; index < STREAMS; index = index + 1) begin : g_stream
      localparam [STREAM_W-1:0] STREAM_ID = index;
      wire stream_write = write_now && (pend_stream_q == STREAM_ID);
      wire stream_read = pass_word_read && needed[index];

      pfd_ram_sp #(
          .DEPTH(QUAD_DEPTH),
          .WIDTH(QUAD_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (stream_write || stream_read),
          .we   (stream_write),
          .addr (stream_write ? pend_word_q : pass_word),
          .wdata(pend_data_q),
          .rdata(quad_rdata[index]),
          .perr (quad_perr[index])
      );
    end
  endgenerate

  // pass output, registered from the RAM outputs
  reg pass_s1;
  reg [POS_W-1:0] pass_pos_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_s1     <= 1'b0;
      pass_pos_s1 <= {POS_W{1'b0}};
    end else begin
      pass_s1 <= pass_issue && !clear;
      if (pass_issue) begin
        pass_pos_s1 <= pass_pos_q;
      end
    end
  end

  reg [PFD_H_BUS_W-1:0] h_masked;
  reg [PFD_R_BUS_W-1:0] r_selected;
  reg [PFD_VBAR_BUS_W-1:0] vbar_selected;
  integer user;
  integer ant;

  always @* begin
    for (user = 0; user < PFD_NU; user = user + 1) begin
      for (ant = 0; ant < PFD_NA; ant = ant + 1) begin
        h_masked[(user*PFD_NA+ant)*EST_DATA_W+:EST_DATA_W] =
            (pass_users_q[user] && pass_ants_q[ant]) ?
            est_rd_h[(user*PFD_NA+ant)*EST_DATA_W+:EST_DATA_W] : {EST_DATA_W{1'b0}};
      end
      vbar_selected[user*SAMPLE_W+:SAMPLE_W] = pass_fb_q[user] ?
          quad_rdata[PFD_NA+user][pass_pos_s1[1:0]*SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
    end
    for (ant = 0; ant < PFD_NA; ant = ant + 1) begin
      r_selected[ant*SAMPLE_W+:SAMPLE_W] = pass_ants_q[ant] ?
          quad_rdata[ant][pass_pos_s1[1:0]*SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_pass_valid <= 1'b0;
      sch_pass_pos   <= {POS_W{1'b0}};
      sch_pass_first <= 1'b0;
      sch_pass_last  <= 1'b0;
    end else begin
      sch_pass_valid <= pass_s1 && !clear;
      if (pass_s1) begin
        sch_pass_pos   <= pass_pos_s1;
        sch_pass_first <= (pass_pos_s1 == {POS_W{1'b0}});
        sch_pass_last  <= (pass_pos_s1 == LAST_POS);
      end
    end
  end

  always @(posedge clk) begin
    if (pass_s1) begin
      sch_pass_h    <= h_masked;
      sch_pass_r    <= r_selected;
      sch_pass_vbar <= vbar_selected;
    end
  end

  assign r_complete = complete_q[PFD_NA-1:0];
  assign pass_busy = pass_busy_q;
  assign est_rd_en = pass_issue;
  assign est_rd_slot = pass_eslot_q;
  assign est_rd_addr = pass_pos_q;
  assign perr = |quad_perr;

  // the queue never fills: at most two transforms are in flight
  wire unused_queue = fwd_queue_ready || fwd_queue_valid || (|fwd_queue_count);

endmodule
