module pfd_ilv_banks_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_perm_cfg_valid,
    input logic [ 3:0] ctl_perm_bank,
    input logic        ctl_perm_kind,
    input logic        ctl_perm_wr_valid,
    input logic [10:0] ctl_perm_waddr,
    input logic [10:0] ctl_perm_wdata,
    input logic        ctl_perm_commit,
    input logic [ 1:0] lane_start,
    input logic [ 7:0] lane_start_bank,
    input logic [ 1:0] lane_start_mode,
    input logic [ 1:0] lane_rd,
    input logic [ 7:0] lane_bank,
    input logic [ 1:0] lane_busy,
    input logic        gather_start,
    input logic [ 3:0] gather_start_bank,
    input logic        gather_start_mode,
    input logic        gather_rd,
    input logic [ 3:0] gather_bank,
    input logic        gather_busy
);

  `include "pfd_defs.vh"

  localparam int Streams = 4;

  // the first step is in reset, later resets may come at any step
  logic first_step = 1'b1;

  always @(posedge clk) begin
    first_step <= 1'b0;
  end

  always @* begin
    if (first_step) begin
      assume (!rst_n);
    end
  end

  // unit under proof
  logic                 perm_busy;
  logic [PFD_BANKS-1:0] perm_valid;
  logic [PFD_BANKS-1:0] perm_kind;
  logic                 perm_fail;
  logic [PFD_BANKS-1:0] bank_hold;
  logic [          1:0] lane_ready;
  logic [         43:0] lane_data;
  logic                 gather_ready;
  logic [         43:0] gather_data;
  logic                 perr;

  pfd_ilv_perm u_perm (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_perm_cfg_valid(ctl_perm_cfg_valid),
      .ctl_perm_bank     (ctl_perm_bank),
      .ctl_perm_kind     (ctl_perm_kind),
      .ctl_perm_wr_valid (ctl_perm_wr_valid),
      .ctl_perm_waddr    (ctl_perm_waddr),
      .ctl_perm_wdata    (ctl_perm_wdata),
      .ctl_perm_commit   (ctl_perm_commit),
      .perm_busy         (perm_busy),
      .perm_valid        (perm_valid),
      .perm_kind         (perm_kind),
      .perm_fail         (perm_fail),
      .bank_hold         (bank_hold),
      .lane_start        (lane_start),
      .lane_start_bank   (lane_start_bank),
      .lane_start_mode   (lane_start_mode),
      .lane_rd           (lane_rd),
      .lane_ready        (lane_ready),
      .lane_data         (lane_data),
      .lane_bank         (lane_bank),
      .lane_busy         (lane_busy),
      .gather_start      (gather_start),
      .gather_start_bank (gather_start_bank),
      .gather_start_mode (gather_start_mode),
      .gather_rd         (gather_rd),
      .gather_ready      (gather_ready),
      .gather_data       (gather_data),
      .gather_bank       (gather_bank),
      .gather_busy       (gather_busy),
      .perr              (perr)
  );

  // the read streams of the lanes and the gather, a stream walks a bank from its start until its
  // last word has come back
  logic [Streams-1:0] walking;
  logic [Streams-1:0] pending;
  logic [Streams-1:0] holding;
  logic [        3:0] walk_bank     [Streams];
  logic [Streams-1:0] start;
  logic [        3:0] start_bank    [Streams];
  logic [Streams-1:0] busy;
  logic [        3:0] busy_bank     [Streams];
  logic [PFD_BANKS-1:0] walked;

  assign walking[0] = u_perm.g_stream[0].u_stream.left_q != '0 || u_perm.g_stream[0].u_stream.pending_q;
  assign walking[1] = u_perm.g_stream[1].u_stream.left_q != '0 || u_perm.g_stream[1].u_stream.pending_q;
  assign walking[2] = u_perm.g_stream[2].u_stream.left_q != '0 || u_perm.g_stream[2].u_stream.pending_q;
  assign walking[3] = u_perm.g_stream[3].u_stream.left_q != '0 || u_perm.g_stream[3].u_stream.pending_q;
  assign walk_bank[0] = u_perm.g_stream[0].u_stream.bank_q;
  assign pending[0] = u_perm.g_stream[0].u_stream.pending_q;
  assign holding[0] = u_perm.g_stream[0].u_stream.count_q != '0;
  assign walk_bank[1] = u_perm.g_stream[1].u_stream.bank_q;
  assign pending[1] = u_perm.g_stream[1].u_stream.pending_q;
  assign holding[1] = u_perm.g_stream[1].u_stream.count_q != '0;
  assign walk_bank[2] = u_perm.g_stream[2].u_stream.bank_q;
  assign pending[2] = u_perm.g_stream[2].u_stream.pending_q;
  assign holding[2] = u_perm.g_stream[2].u_stream.count_q != '0;
  assign walk_bank[3] = u_perm.g_stream[3].u_stream.bank_q;
  assign pending[3] = u_perm.g_stream[3].u_stream.pending_q;
  assign holding[3] = u_perm.g_stream[3].u_stream.count_q != '0;
  assign start = {gather_start, gather_start, lane_start};
  assign start_bank[0] = lane_start_bank[3:0];
  assign start_bank[1] = lane_start_bank[7:4];
  assign start_bank[2] = gather_start_bank;
  assign start_bank[3] = gather_start_bank;
  assign busy = {gather_busy, gather_busy, lane_busy};
  assign busy_bank[0] = lane_bank[3:0];
  assign busy_bank[1] = lane_bank[7:4];
  assign busy_bank[2] = gather_bank;
  assign busy_bank[3] = gather_bank;

  logic [PFD_BANKS-1:0] started;

  always @* begin
    walked  = '0;
    started = '0;
    for (int stream = 0; stream < Streams; stream++) begin
      if (walking[stream]) begin
        walked[walk_bank[stream]] = 1'b1;
      end
      if (start[stream]) begin
        started[start_bank[stream]] = 1'b1;
      end
    end
  end

  // A table load is open from its PERM_CTRL write, or from a PERM_COMMIT with the full count, until
  // a commit has built the bank, and a load of bank 0 is open after reset. A commit with another
  // count fails at once and writes nothing.
  logic load_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open <= 1'b1;
    end else if (ctl_perm_cfg_valid || u_perm.commit_accept) begin
      load_open <= 1'b1;
    end else if (u_perm.build_done && u_perm.build_done_commit && u_perm.build_done_ok) begin
      load_open <= 1'b0;
    end
  end

  wire [3:0] load_bank = u_perm.load_bank_q;

  // A lane or the gather starts a stream only when it is idle, on a bank that is not held and
  // not under a load that has no commit yet, and it shows the stream's bank as busy while the
  // stream walks it. pfd_ctl takes one register write a cycle and refuses a load, a table write or
  // a commit while a commit is pending or building, and a load or a table write to a bank in use.
  // A commit may meet a stream on its bank.
  always @* begin
    if (rst_n) begin
      for (int stream = 0; stream < Streams; stream++) begin
        if (start[stream]) begin
          assume (!walking[stream] && !holding[stream]);
          assume (!bank_hold[start_bank[stream]]);
          assume (!(load_open && !perm_busy && load_bank == start_bank[stream]));
        end
        if (walking[stream]) begin
          assume (busy[stream] && busy_bank[stream] == walk_bank[stream]);
        end
      end
      assume (32'(ctl_perm_cfg_valid) + 32'(ctl_perm_wr_valid) + 32'(ctl_perm_commit) <= 1);
      assume (!(ctl_perm_cfg_valid || ctl_perm_wr_valid || ctl_perm_commit) || !perm_busy);
      assume (!ctl_perm_cfg_valid || !(walked[ctl_perm_bank] || started[ctl_perm_bank]));
      assume (!ctl_perm_wr_valid || !(walked[load_bank] || started[load_bank]));
    end
  end

  // commit interlock: no stream starts on a bank whose commit is pending or building, and no build
  // starts on a bank that a stream walks or starts on
  wire       commit_building = (u_perm.build_active || u_perm.build_done) && u_perm.build_done_commit;
  wire       build_start = u_perm.start_commit || u_perm.start_rebuild;
  wire [3:0] build_start_bank = u_perm.start_commit ? u_perm.commit_bank_q : u_perm.rebuild_bank;
  logic [PFD_BANKS-1:0] committing;

  always @* begin
    committing = '0;
    if (u_perm.commit_pending_q) begin
      committing[u_perm.commit_bank_q] = 1'b1;
    end
    if (commit_building) begin
      committing[u_perm.build_bank] = 1'b1;
    end
  end

  always @* begin
    if (rst_n) begin
      stream_start_not_committing : assert ((started & committing) == '0);
      build_start_not_in_use :
      assert (!build_start || !(walked[build_start_bank] || started[build_start_bank]));
    end
  end

  // a bank is written by a load or a build only while no stream walks it, so a stream's read is
  // never displaced from the bank's port
  wire build_write = u_perm.build_en && u_perm.build_we;
  wire load_write = u_perm.load_flush_q;
  wire [3:0] read_bank = u_perm.stream_req_bank_q;

  always @* begin
    if (rst_n) begin
      build_not_walked : assert (!u_perm.build_en || !walked[u_perm.build_bank]);
      load_not_walked : assert (!load_write || !walked[u_perm.load_flush_bank_q]);
      read_keeps_port :
      assert (!u_perm.stream_req_q || (!(u_perm.build_en && u_perm.build_bank == read_bank) &&
          !(load_write && u_perm.load_flush_bank_q == read_bank)));
    end
  end

  // strengthening: a bank under build or load is walked by no stream, and the load's state follows
  // its bank
  logic [1:0] request_stream;

  assign request_stream = u_perm.stream_req_index_q;

  always @* begin
    if (rst_n) begin
      build_in_step : assert (!u_perm.build_active || !walked[u_perm.build_bank]);
      load_not_in_use : assert (!(load_open && !perm_busy && walked[load_bank]));
      load_flush_in_step : assert (!load_write || (load_open && u_perm.load_flush_bank_q == load_bank));
      commit_in_step : assert (!u_perm.commit_pending_q || (load_open && u_perm.commit_bank_q == load_bank));
      commit_build_in_step :
      assert (!((u_perm.build_active || u_perm.build_done) && u_perm.u_build.commit_q) ||
          (load_open && u_perm.build_bank == load_bank));
      load_closed_in_step : assert (load_open || u_perm.load_count_q >= u_perm.load_length);
      one_commit_in_step :
      assert (!(u_perm.commit_pending_q && u_perm.u_build.commit_q && (u_perm.build_active ||
          u_perm.build_done)));
      commit_count_in_step :
      assert (!(u_perm.commit_pending_q || (u_perm.u_build.commit_q && (u_perm.build_active ||
          u_perm.build_done))) || u_perm.load_count_q == u_perm.load_length);
      request_in_step :
      assert (!u_perm.stream_req_q || (walking[request_stream] &&
          pending[request_stream] && walk_bank[request_stream] == read_bank));
    end
  end

  // A commit's build starts only on a bank with no damaged direction, because it reads the forward
  // direction. Damage is marked only in a valid bank, and the load's bank is valid only while the
  // load holds exactly the table length, so a commit with any other count finds its bank invalid.
  wire [PFD_BANKS-1:0] damage = u_perm.fwd_bad_q | u_perm.inv_bad_q;

  always @* begin
    if (rst_n) begin
      commit_start_undamaged :
      assert (!u_perm.start_commit || !damage[u_perm.commit_bank_q]);
      damage_in_valid_bank : assert ((damage & ~perm_valid) == '0);
      damage_one_direction : assert ((u_perm.fwd_bad_q & u_perm.inv_bad_q) == '0);
      load_valid_full : assert (!perm_valid[load_bank] || u_perm.load_count_q == u_perm.load_length);
      rebuild_allow_in_step :
      assert (u_perm.rebuild_allow_q == (u_perm.commit_pending_q ? 16'(1) << u_perm.commit_bank_q : '1));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (load_write && walking != '0);
      cover (u_perm.stream_req_q && load_open && walking[0] && walking[2]);
      cover (perm_fail && !u_perm.build_active && !u_perm.build_done && walking != '0);
    end
  end

endmodule
