module pfd_ilv_perm (
    clk,
    rst_n,
    flush,
    ctl_perm_cfg_valid,
    ctl_perm_bank,
    ctl_perm_kind,
    ctl_perm_wr_valid,
    ctl_perm_waddr,
    ctl_perm_wdata,
    ctl_perm_commit,
    perm_busy,
    perm_valid,
    perm_kind,
    perm_fail,
    perm_rebuild,
    perm_build_bank,
    bank_hold,
    lane_start,
    lane_start_bank,
    lane_start_mode,
    lane_rd,
    lane_ready,
    lane_data,
    lane_bank,
    lane_busy,
    gather_start,
    gather_start_bank,
    gather_start_mode,
    gather_rd,
    gather_ready,
    gather_data,
    gather_bank,
    gather_busy,
    perr
);

  `include "pfd_defs.vh"

  localparam integer LANES = 2;
  localparam integer STREAMS = 4;
  localparam integer TURN_W = 2;
  localparam integer BANK_W = 4;
  localparam integer POS_W = 11;
  localparam integer SLOTS = 16;
  localparam integer SLOT_W = 4;
  localparam integer WORD_W = SLOTS * POS_W;
  localparam integer ADDR_W = 8;
  localparam integer PAIR_W = 2 * POS_W;
  localparam integer COUNT_W = 12;
  localparam [COUNT_W-1:0] BIT_LENGTH = 12'd2048;
  localparam [COUNT_W-1:0] SYMBOL_LENGTH = 12'd1024;
  localparam DIR_INVERSE = 1'b0;

  // stream walks: word counts and first words of each half
  localparam [ADDR_W-1:0] INVERSE_BASE = 8'd128;
  localparam [ADDR_W-1:0] BIT_HALF_WORDS = 8'd64;
  localparam [ADDR_W-1:0] SYMBOL_HALF_WORDS = 8'd32;
  localparam [ADDR_W-1:0] BIT_WORDS = 8'd128;
  localparam [ADDR_W-1:0] SYMBOL_WORDS = 8'd64;
  localparam integer GATHER_LOW = 2;
  localparam integer GATHER_HIGH = 3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire ctl_perm_cfg_valid;
  input wire [BANK_W-1:0] ctl_perm_bank;
  input wire ctl_perm_kind;
  input wire ctl_perm_wr_valid;
  input wire [POS_W-1:0] ctl_perm_waddr;
  input wire [POS_W-1:0] ctl_perm_wdata;
  input wire ctl_perm_commit;
  output wire perm_busy;
  output wire [PFD_BANKS-1:0] perm_valid;
  output wire [PFD_BANKS-1:0] perm_kind;
  output wire perm_fail;
  output wire perm_rebuild;
  output wire [BANK_W-1:0] perm_build_bank;
  output wire [PFD_BANKS-1:0] bank_hold;
  input wire [LANES-1:0] lane_start;
  input wire [LANES*BANK_W-1:0] lane_start_bank;
  input wire [LANES-1:0] lane_start_mode;
  input wire [LANES-1:0] lane_rd;
  output wire [LANES-1:0] lane_ready;
  output wire [LANES*PAIR_W-1:0] lane_data;
  input wire [LANES*BANK_W-1:0] lane_bank;
  input wire [LANES-1:0] lane_busy;
  input wire gather_start;
  input wire [BANK_W-1:0] gather_start_bank;
  input wire gather_start_mode;
  input wire gather_rd;
  output wire gather_ready;
  output wire [2*PAIR_W-1:0] gather_data;
  input wire [BANK_W-1:0] gather_bank;
  input wire gather_busy;
  output wire perr;

  // bank flags
  reg [PFD_BANKS-1:0] valid_q;
  reg [PFD_BANKS-1:0] kind_q;
  reg [PFD_BANKS-1:0] fwd_bad_q;
  reg [PFD_BANKS-1:0] inv_bad_q;

  // table load
  reg [BANK_W-1:0] load_bank_q;
  reg load_kind_q;
  reg [COUNT_W-1:0] load_count_q;
  reg [WORD_W-1:0] load_word_q;
  reg load_flush_q;
  reg [BANK_W-1:0] load_flush_bank_q;
  reg [ADDR_W-1:0] load_flush_addr_q;
  reg commit_pending_q;
  reg [BANK_W-1:0] commit_bank_q;
  reg commit_kind_q;
  reg [PFD_BANKS-1:0] rebuild_allow_q;
  reg fail_q;

  // builder
  wire build_active;
  wire [BANK_W-1:0] build_bank;
  wire build_en;
  wire build_we;
  wire [ADDR_W-1:0] build_addr;
  wire [WORD_W-1:0] build_wdata;
  reg [WORD_W-1:0] build_rdata;
  reg build_perr;
  wire build_done;
  wire build_done_ok;
  wire build_done_commit;
  wire build_done_dir;
  wire [BANK_W-1:0] build_done_bank;

  // banks
  wire [PFD_BANKS*WORD_W-1:0] bank_rdata;
  wire [PFD_BANKS-1:0] bank_perr;
  wire [PFD_BANKS-1:0] bank_read_inverse;

  wire [COUNT_W-1:0] load_length = load_kind_q ? SYMBOL_LENGTH : BIT_LENGTH;
  wire load_write = ctl_perm_wr_valid && load_count_q < load_length;
  wire load_overrun = ctl_perm_wr_valid && !(load_count_q < load_length);
  wire commit_accept = ctl_perm_commit && load_count_q == load_length;
  wire commit_refuse = ctl_perm_commit && load_count_q != load_length;
  wire [PFD_BANKS-1:0] damaged = valid_q & (fwd_bad_q ^ inv_bad_q);

  // rebuild candidates, lowest bank first
  reg [PFD_BANKS-1:0] in_use;
  reg [PFD_BANKS-1:0] candidates;
  reg [BANK_W-1:0] rebuild_bank;
  integer b;
  always @* begin
    in_use = {PFD_BANKS{1'b0}};
    for (b = 0; b < LANES; b = b + 1) begin
      if (lane_busy[b]) begin
        in_use[lane_bank[b*BANK_W+:BANK_W]] = 1'b1;
      end
    end
    if (gather_busy) begin
      in_use[gather_bank] = 1'b1;
    end
    candidates = damaged & ~in_use & rebuild_allow_q;
    if (ctl_perm_cfg_valid) begin
      candidates[ctl_perm_bank] = 1'b0;
    end
    rebuild_bank = {BANK_W{1'b0}};
    for (b = PFD_BANKS - 1; b >= 0; b = b - 1) begin
      if (candidates[b]) begin
        rebuild_bank = b[BANK_W-1:0];
      end
    end
  end

  // A build starts only once the last load word has reached its bank, because
  // the builder takes the port from the load.
  wire load_last_entry = load_write && ctl_perm_waddr[SLOT_W-1:0] == {SLOT_W{1'b1}};
  wire load_pending = load_last_entry || load_flush_q;
  wire builder_idle = !build_active && !build_done && !load_pending;

  // A commit waits for every lane or gather already on its bank, because a stream started in the
  // cycle of the PERM_COMMIT write was not yet held. While it is pending only its own bank may be
  // rebuilt, and that rebuild goes first because the commit reads the forward direction.
  wire start_commit = builder_idle && commit_pending_q && !in_use[commit_bank_q]
      && !damaged[commit_bank_q];
  wire start_rebuild = builder_idle && |candidates;
  wire cancel = ctl_perm_cfg_valid && build_active && !build_done_commit
      && build_bank == ctl_perm_bank;

  pfd_ilv_build u_build (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_commit || start_rebuild),
      .start_bank    (start_commit ? commit_bank_q : rebuild_bank),
      .start_kind    (start_commit ? commit_kind_q : kind_q[rebuild_bank]),
      .start_dir     (start_commit ? DIR_INVERSE : !inv_bad_q[rebuild_bank]),
      .start_commit  (start_commit),
      .cancel        (cancel),
      .active        (build_active),
      .bank          (build_bank),
      .ram_en        (build_en),
      .ram_we        (build_we),
      .ram_addr      (build_addr),
      .ram_wdata     (build_wdata),
      .ram_rdata     (build_rdata),
      .ram_perr      (build_perr),
      .done          (build_done),
      .done_ok       (build_done_ok),
      .done_commit   (build_done_commit),
      .done_dir      (build_done_dir),
      .done_bank     (build_done_bank)
  );

  // flags and load state
  wire [PFD_BANKS-1:0] fwd_bad_next = fwd_bad_q | (bank_perr & ~bank_read_inverse & valid_q);
  wire [PFD_BANKS-1:0] inv_bad_next = inv_bad_q | (bank_perr & bank_read_inverse & valid_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q           <= {PFD_BANKS{1'b0}};
      kind_q            <= {PFD_BANKS{1'b0}};
      fwd_bad_q         <= {PFD_BANKS{1'b0}};
      inv_bad_q         <= {PFD_BANKS{1'b0}};
      load_bank_q       <= {BANK_W{1'b0}};
      load_kind_q       <= 1'b0;
      load_count_q      <= {COUNT_W{1'b0}};
      load_flush_q      <= 1'b0;
      load_flush_bank_q <= {BANK_W{1'b0}};
      load_flush_addr_q <= {ADDR_W{1'b0}};
      commit_pending_q  <= 1'b0;
      commit_bank_q     <= {BANK_W{1'b0}};
      commit_kind_q     <= 1'b0;
      rebuild_allow_q   <= {PFD_BANKS{1'b1}};
      fail_q            <= 1'b0;
    end else begin
      // damage to both directions invalidates the bank
      valid_q <= valid_q & ~(fwd_bad_next & inv_bad_next);
      fwd_bad_q <= fwd_bad_next & ~(fwd_bad_next & inv_bad_next);
      inv_bad_q <= inv_bad_next & ~(fwd_bad_next & inv_bad_next);

      // a commit's build leaves both directions clean, because it started on an undamaged bank and
      // rewrote the inverse
      fail_q <= (build_done && build_done_commit && !build_done_ok) || commit_refuse;
      if (build_done && build_done_commit) begin
        valid_q[build_done_bank]   <= build_done_ok;
        fwd_bad_q[build_done_bank] <= 1'b0;
        inv_bad_q[build_done_bank] <= 1'b0;
      end
      if (build_done && !build_done_commit) begin
        if (!build_done_ok) begin
          valid_q[build_done_bank]   <= 1'b0;
          fwd_bad_q[build_done_bank] <= 1'b0;
          inv_bad_q[build_done_bank] <= 1'b0;
        end else if (build_done_dir == DIR_INVERSE) begin
          inv_bad_q[build_done_bank] <= 1'b0;
        end else begin
          fwd_bad_q[build_done_bank] <= 1'b0;
        end
      end

      if (ctl_perm_cfg_valid) begin
        valid_q[ctl_perm_bank]   <= 1'b0;
        kind_q[ctl_perm_bank]    <= ctl_perm_kind;
        fwd_bad_q[ctl_perm_bank] <= 1'b0;
        inv_bad_q[ctl_perm_bank] <= 1'b0;
        load_bank_q              <= ctl_perm_bank;
        load_kind_q              <= ctl_perm_kind;
        load_count_q             <= {COUNT_W{1'b0}};
      end else begin
        if (ctl_perm_wr_valid && load_count_q != {COUNT_W{1'b1}}) begin
          load_count_q <= load_count_q + 1'b1;
        end
        if (load_overrun) begin
          valid_q[load_bank_q]   <= 1'b0;
          fwd_bad_q[load_bank_q] <= 1'b0;
          inv_bad_q[load_bank_q] <= 1'b0;
        end
      end

      // T is written a whole word at a time, after its sixteenth entry
      load_flush_q      <= load_last_entry;
      load_flush_bank_q <= load_bank_q;
      load_flush_addr_q <= {1'b0, ctl_perm_waddr[POS_W-1:SLOT_W]};

      // a commit with the wrong count is never pending
      if (commit_accept) begin
        commit_pending_q <= 1'b1;
        commit_bank_q    <= load_bank_q;
        commit_kind_q    <= load_kind_q;
        rebuild_allow_q  <= {{(PFD_BANKS - 1) {1'b0}}, 1'b1} << load_bank_q;
      end else if (start_commit) begin
        commit_pending_q <= 1'b0;
        rebuild_allow_q  <= {PFD_BANKS{1'b1}};
      end
    end
  end

  always @(posedge clk) begin
    if (load_write) begin
      load_word_q[ctl_perm_waddr[SLOT_W-1:0]*POS_W+:POS_W] <= ctl_perm_wdata;
    end
  end

  // flush copy of the read streams; the banks, their flags, the load and the builder go on
  reg flush_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // read streams: lane 0, lane 1, gather low, gather high
  reg  [        TURN_W-1:0] turn_q;
  wire [       STREAMS-1:0] stream_start;
  wire [STREAMS*BANK_W-1:0] stream_start_bank;
  wire [STREAMS*ADDR_W-1:0] stream_start_base;
  wire [STREAMS*ADDR_W-1:0] stream_start_words;
  wire [       STREAMS-1:0] stream_start_pair;
  wire [       STREAMS-1:0] stream_take;
  wire [       STREAMS-1:0] stream_want;
  wire [STREAMS*BANK_W-1:0] stream_bank;
  wire [STREAMS*ADDR_W-1:0] stream_addr;
  wire [       STREAMS-1:0] stream_ready;
  wire [STREAMS*PAIR_W-1:0] stream_data;
  reg                       stream_req_q;
  reg  [        TURN_W-1:0] stream_req_index_q;
  reg  [        BANK_W-1:0] stream_req_bank_q;
  reg  [        ADDR_W-1:0] stream_req_addr_q;
  reg                       stream_ret_q;
  reg  [        TURN_W-1:0] stream_ret_index_q;
  reg  [        BANK_W-1:0] stream_ret_bank_q;
  reg  [        WORD_W-1:0] stream_word;

  wire [        ADDR_W-1:0] gather_words = gather_start_mode ? SYMBOL_HALF_WORDS : BIT_HALF_WORDS;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane_walk
      assign stream_start[g] = lane_start[g];
      assign stream_start_bank[g*BANK_W+:BANK_W] = lane_start_bank[g*BANK_W+:BANK_W];
      assign stream_start_base[g*ADDR_W+:ADDR_W] = INVERSE_BASE;
      assign stream_start_words[g*ADDR_W+:ADDR_W] = lane_start_mode[g] ? SYMBOL_WORDS : BIT_WORDS;
      assign stream_start_pair[g] = !lane_start_mode[g];
      assign stream_take[g] = lane_rd[g];
    end
  endgenerate

  assign stream_start[GATHER_LOW] = gather_start;
  assign stream_start_bank[GATHER_LOW*BANK_W+:BANK_W] = gather_start_bank;
  assign stream_start_base[GATHER_LOW*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
  assign stream_start_words[GATHER_LOW*ADDR_W+:ADDR_W] = gather_words;
  assign stream_start_pair[GATHER_LOW] = !gather_start_mode;
  assign stream_take[GATHER_LOW] = gather_rd;

  assign stream_start[GATHER_HIGH] = gather_start;
  assign stream_start_bank[GATHER_HIGH*BANK_W+:BANK_W] = gather_start_bank;
  assign stream_start_base[GATHER_HIGH*ADDR_W+:ADDR_W] = gather_words;
  assign stream_start_words[GATHER_HIGH*ADDR_W+:ADDR_W] = gather_words;
  assign stream_start_pair[GATHER_HIGH] = !gather_start_mode;
  assign stream_take[GATHER_HIGH] = gather_rd;

  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_stream
      pfd_ilv_stream u_stream (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (flush_q),
          .start      (stream_start[g]),
          .start_bank (stream_start_bank[g*BANK_W+:BANK_W]),
          .start_base (stream_start_base[g*ADDR_W+:ADDR_W]),
          .start_words(stream_start_words[g*ADDR_W+:ADDR_W]),
          .start_pair (stream_start_pair[g]),
          .turn       (turn_q == g),
          .want       (stream_want[g]),
          .read_bank  (stream_bank[g*BANK_W+:BANK_W]),
          .read_addr  (stream_addr[g*ADDR_W+:ADDR_W]),
          .fill_valid (stream_ret_q && stream_ret_index_q == g),
          .fill_word  (stream_word),
          .ready      (stream_ready[g]),
          .take       (stream_take[g]),
          .data       (stream_data[g*PAIR_W+:PAIR_W])
      );
    end
  endgenerate

  // turns rotate every cycle, so two streams never meet on one port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q             <= {TURN_W{1'b0}};
      stream_req_q       <= 1'b0;
      stream_req_index_q <= {TURN_W{1'b0}};
      stream_req_bank_q  <= {BANK_W{1'b0}};
      stream_req_addr_q  <= {ADDR_W{1'b0}};
      stream_ret_q       <= 1'b0;
      stream_ret_index_q <= {TURN_W{1'b0}};
      stream_ret_bank_q  <= {BANK_W{1'b0}};
    end else if (flush_q) begin
      turn_q             <= {TURN_W{1'b0}};
      stream_req_q       <= 1'b0;
      stream_req_index_q <= {TURN_W{1'b0}};
      stream_req_bank_q  <= {BANK_W{1'b0}};
      stream_req_addr_q  <= {ADDR_W{1'b0}};
      stream_ret_q       <= 1'b0;
      stream_ret_index_q <= {TURN_W{1'b0}};
      stream_ret_bank_q  <= {BANK_W{1'b0}};
    end else begin
      turn_q             <= turn_q + 1'b1;
      stream_req_q       <= stream_want[turn_q];
      stream_req_index_q <= turn_q;
      stream_req_bank_q  <= stream_bank[turn_q*BANK_W+:BANK_W];
      stream_req_addr_q  <= stream_addr[turn_q*ADDR_W+:ADDR_W];
      stream_ret_q       <= stream_req_q;
      stream_ret_index_q <= stream_req_index_q;
      stream_ret_bank_q  <= stream_req_bank_q;
    end
  end

  // banks
  generate
    for (g = 0; g < PFD_BANKS; g = g + 1) begin : g_bank
      pfd_ilv_bank #(
          .BANK(g)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .build_en    (build_en),
          .build_bank  (build_bank),
          .build_we    (build_we),
          .build_addr  (build_addr),
          .load_en     (load_flush_q),
          .load_bank   (load_flush_bank_q),
          .load_addr   (load_flush_addr_q),
          .load_word   (load_word_q),
          .build_word  (build_wdata),
          .stream_en   (stream_req_q),
          .stream_bank (stream_req_bank_q),
          .stream_addr (stream_req_addr_q),
          .rdata       (bank_rdata[g*WORD_W+:WORD_W]),
          .perr        (bank_perr[g]),
          .read_inverse(bank_read_inverse[g])
      );
    end
  endgenerate

  // read data: one bus for the streams, one for the builder
  reg [PFD_BANKS-1:0] build_read;
  always @* begin
    stream_word = bank_rdata[0+:WORD_W];
    build_rdata = bank_rdata[0+:WORD_W];
    build_perr  = 1'b0;
    build_read  = {PFD_BANKS{1'b0}};
    for (b = 1; b < PFD_BANKS; b = b + 1) begin
      if (stream_ret_bank_q == b[BANK_W-1:0]) begin
        stream_word = bank_rdata[b*WORD_W+:WORD_W];
      end
      if (build_bank == b[BANK_W-1:0]) begin
        build_rdata = bank_rdata[b*WORD_W+:WORD_W];
      end
    end
    for (b = 0; b < PFD_BANKS; b = b + 1) begin
      if (build_bank == b[BANK_W-1:0]) begin
        build_perr    = build_active && bank_perr[b];
        build_read[b] = build_active;
      end
    end
  end

  // a bank waits while its rebuild is due or running, and while its commit keeps perm_busy high
  reg [PFD_BANKS-1:0] hold;
  always @* begin
    hold = damaged;
    if (commit_pending_q) begin
      hold[commit_bank_q] = 1'b1;
    end
    if (build_active || (build_done && build_done_commit)) begin
      hold[build_bank] = 1'b1;
    end
  end

  assign lane_ready   = stream_ready[LANES-1:0];
  assign lane_data    = stream_data[0+:LANES*PAIR_W];
  assign gather_ready = stream_ready[GATHER_LOW] && stream_ready[GATHER_HIGH];
  assign gather_data  = stream_data[GATHER_LOW*PAIR_W+:2*PAIR_W];
  assign bank_hold    = hold;
  assign perm_busy    = commit_pending_q || ((build_active || build_done) && build_done_commit);
  assign perm_rebuild = (build_active || build_done) && !build_done_commit;
  assign perm_valid   = valid_q;
  assign perm_kind    = kind_q;
  assign perm_fail    = fail_q;

  // a commit waiting behind a rebuild shows the rebuild's bank until its own build starts
  assign perm_build_bank = (build_active || build_done) ? build_bank
      : commit_pending_q ? commit_bank_q : {BANK_W{1'b0}};

  // a builder read with a parity error acts through the bank's flags alone, so it fails no job
  // that does not name the bank
  assign perr         = |(bank_perr & ~build_read);

endmodule
