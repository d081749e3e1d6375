module pfd_dec (
    clk,
    rst_n,
    sch_flush,
    ilv_dec_valid,
    ilv_dec_ready,
    ilv_dec_data,
    ilv_dec_first,
    ilv_dec_last,
    ilv_dec_user,
    ilv_dec_mode,
    ctl_trellis_wr_valid,
    ctl_trellis_table,
    ctl_trellis_state,
    ctl_trellis_branch,
    ctl_trellis_wdata,
    dec_trellis_rdata,
    dec_ext_valid,
    dec_ext_step,
    dec_ext_data,
    dec_app_data,
    dec_ext_user,
    dec_ext_last,
    dec_done_valid,
    dec_done_user,
    dec_done_crc,
    sch_rel_valid,
    sch_rel_send,
    sch_rel_header,
    dec_bits_idle,
    dec_bits_valid,
    sch_dec_drop,
    dec_perr,
    m_axis_bits_tvalid,
    m_axis_bits_tready,
    m_axis_bits_tdata,
    m_axis_bits_tlast
);

  `include "pfd_defs.vh"

  localparam integer LANES = 2;
  localparam integer TABLES = 2;
  localparam integer CANDIDATES = PFD_STATES_MAX * PFD_BRANCHES_MAX;
  localparam integer STATE_W = 4;
  localparam integer WAY_W = 3;
  localparam integer MESSAGE_W = 3;
  localparam integer CODE_W = 4;
  localparam integer SYMBOLS = 1 << CODE_W;
  localparam integer APP_BUS_W = SYMBOLS * PFD_APP_W;
  localparam integer WORD_W = PFD_WIN * MESSAGE_W;
  localparam integer USER_W = 3;
  localparam integer TAG_W = 1 + USER_W;
  localparam integer LLR_PAIR_W = 2 * PFD_LLR_W;
  localparam integer STEP_W = PFD_LOG2N;
  localparam integer WINDOW_W = PFD_LOG2N - $clog2(PFD_WIN);
  localparam integer TRELLIS_W = 16;
  localparam integer HD_ADDR_W = 7;
  localparam integer SKID_W = LLR_PAIR_W + 3 + USER_W;

  input wire clk;
  input wire rst_n;
  input wire sch_flush;
  input wire [LANES-1:0] ilv_dec_valid;
  output wire [LANES-1:0] ilv_dec_ready;
  input wire [LANES*LLR_PAIR_W-1:0] ilv_dec_data;
  input wire [LANES-1:0] ilv_dec_first;
  input wire [LANES-1:0] ilv_dec_last;
  input wire [LANES*USER_W-1:0] ilv_dec_user;
  input wire [LANES-1:0] ilv_dec_mode;
  input wire ctl_trellis_wr_valid;
  input wire ctl_trellis_table;
  input wire [STATE_W-1:0] ctl_trellis_state;
  input wire [WAY_W-1:0] ctl_trellis_branch;
  input wire [TRELLIS_W-1:0] ctl_trellis_wdata;
  output wire [TABLES*TRELLIS_W-1:0] dec_trellis_rdata;
  output wire [LANES-1:0] dec_ext_valid;
  output wire [LANES*STEP_W-1:0] dec_ext_step;
  output wire [LANES*LLR_PAIR_W-1:0] dec_ext_data;
  output wire [LANES*APP_BUS_W-1:0] dec_app_data;
  output wire [LANES*USER_W-1:0] dec_ext_user;
  output wire [LANES-1:0] dec_ext_last;
  output wire [LANES-1:0] dec_done_valid;
  output wire [LANES*USER_W-1:0] dec_done_user;
  output wire [LANES-1:0] dec_done_crc;
  input wire [LANES-1:0] sch_rel_valid;
  input wire [LANES-1:0] sch_rel_send;
  input wire [LANES*PFD_BITS_W-1:0] sch_rel_header;
  output wire dec_bits_idle;
  output wire dec_bits_valid;
  input wire sch_dec_drop;
  output wire dec_perr;
  output wire m_axis_bits_tvalid;
  input wire m_axis_bits_tready;
  output wire [PFD_BITS_W-1:0] m_axis_bits_tdata;
  output wire m_axis_bits_tlast;

  // local reset release, one copy per submodule instance
  localparam integer RST_TABLE = 0;
  localparam integer RST_SKID = RST_TABLE + TABLES;
  localparam integer RST_LANE = RST_SKID + LANES;
  localparam integer RST_HD = RST_LANE + LANES;
  localparam integer RST_BITS = RST_HD + LANES;
  localparam integer RST_UNIT = RST_BITS + 1;
  localparam integer RST_FANOUT = RST_UNIT + 1;

  wire [RST_FANOUT-1:0] rst_local_n;
  wire rst_unit_n = rst_local_n[RST_UNIT];

  pfd_rst_local #(
      .FANOUT(RST_FANOUT)
  ) u_rst_local (
      .clk        (clk),
      .rst_n      (rst_n),
      .rst_local_n(rst_local_n)
  );

  // flush at the boundary; the lanes and their buffers keep copies of their own
  reg flush_q;
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= sch_flush;
    end
  end

  // trellis tables, 0 for QPSK and 1 for 16-QAM
  wire [          TABLES*CANDIDATES-1:0] table_branch_valid;
  wire [  TABLES*CANDIDATES*STATE_W-1:0] table_branch_next;
  wire [TABLES*CANDIDATES*MESSAGE_W-1:0] table_branch_message;
  wire [   TABLES*CANDIDATES*CODE_W-1:0] table_branch_code;
  wire [          TABLES*CANDIDATES-1:0] table_pred_valid;
  wire [  TABLES*CANDIDATES*STATE_W-1:0] table_pred_source;
  wire [  TABLES*CANDIDATES*SYMBOLS-1:0] table_pred_codes;
  wire [                     TABLES-1:0] table_ready;
  wire [                     TABLES-1:0] table_fail;
  wire [           TABLES*TRELLIS_W-1:0] table_rdata;

  genvar index;
  generate
    for (index = 0; index < TABLES; index = index + 1) begin : g_table
      pfd_dec_trellis #(
          .RESET_CODE(index)
      ) u_trellis (
          .clk           (clk),
          .rst_n         (rst_local_n[RST_TABLE+index]),
          .wr_valid      (ctl_trellis_wr_valid && ctl_trellis_table == index),
          .wr_state      (ctl_trellis_state),
          .wr_branch     (ctl_trellis_branch),
          .wr_data       (ctl_trellis_wdata),
          .rd_state      (ctl_trellis_state),
          .rd_branch     (ctl_trellis_branch),
          .rd_data       (table_rdata[index*TRELLIS_W+:TRELLIS_W]),
          .branch_valid  (table_branch_valid[index*CANDIDATES+:CANDIDATES]),
          .branch_next   (table_branch_next[index*CANDIDATES*STATE_W+:CANDIDATES*STATE_W]),
          .branch_message(table_branch_message[index*CANDIDATES*MESSAGE_W+:CANDIDATES*MESSAGE_W]),
          .branch_code   (table_branch_code[index*CANDIDATES*CODE_W+:CANDIDATES*CODE_W]),
          .pred_valid    (table_pred_valid[index*CANDIDATES+:CANDIDATES]),
          .pred_source   (table_pred_source[index*CANDIDATES*STATE_W+:CANDIDATES*STATE_W]),
          .pred_codes    (table_pred_codes[index*CANDIDATES*SYMBOLS+:CANDIDATES*SYMBOLS]),
          .ready         (table_ready[index]),
          .fail          (table_fail[index])
      );
    end
  endgenerate

  assign dec_trellis_rdata = table_rdata;

  // lanes
  wire [           LANES-1:0] send_valid;
  wire [           LANES-1:0] send_buffer;
  wire [    LANES*USER_W-1:0] send_user;
  wire [           LANES-1:0] send_mode;
  wire [           LANES-1:0] rd_en;
  wire [           LANES-1:0] rd_buffer;
  wire [ LANES*HD_ADDR_W-1:0] rd_addr;
  wire [LANES*PFD_BITS_W-1:0] rd_data;
  wire [           LANES-1:0] sent_valid;
  wire [           LANES-1:0] sent_buffer;
  wire [           LANES-1:0] flight_valid;
  wire [           LANES-1:0] flight_buffer;
  wire [           LANES-1:0] lane_perr;
  wire [           LANES-1:0] hd_perr;

  generate
    for (index = 0; index < LANES; index = index + 1) begin : g_lane
      wire                            skid_ready;
      wire                            step_valid;
      wire                            step_ready;
      wire [              SKID_W-1:0] step_data;
      wire                            mode;
      wire                            idle;
      wire                            alloc_ready;
      wire                            alloc_buffer;
      wire                            block_start;
      wire [               TAG_W-1:0] ext_tag;
      wire                            word_valid;
      wire [            WINDOW_W-1:0] word_index;
      wire [              WORD_W-1:0] word_data;
      wire [               TAG_W-1:0] word_tag;
      wire                            word_last;
      wire                            word_mode;
      wire [          CANDIDATES-1:0] branch_valid;
      wire [  CANDIDATES*STATE_W-1:0] branch_next;
      wire [   CANDIDATES*CODE_W-1:0] branch_code;
      wire [CANDIDATES*MESSAGE_W-1:0] branch_message;
      wire [          CANDIDATES-1:0] pred_valid;
      wire [  CANDIDATES*STATE_W-1:0] pred_source;
      wire [  CANDIDATES*SYMBOLS-1:0] pred_codes;

      // input register, emptied by the flush (two entries in two of its cycles)
      pfd_skid #(
          .WIDTH(SKID_W)
      ) u_skid (
          .clk(clk),
          .rst_n(rst_local_n[RST_SKID+index]),
          .in_valid(ilv_dec_valid[index] && !flush_q),
          .in_ready(skid_ready),
          .in_data({
            ilv_dec_mode[index],
            ilv_dec_user[index*USER_W+:USER_W],
            ilv_dec_last[index],
            ilv_dec_first[index],
            ilv_dec_data[index*LLR_PAIR_W+:LLR_PAIR_W]
          }),
          .out_valid(step_valid),
          .out_ready(step_ready || flush_q),
          .out_data(step_data)
      );

      assign ilv_dec_ready[index] = skid_ready && !flush_q;

      // table of the lane's mode
      assign branch_valid = table_branch_valid[mode*CANDIDATES+:CANDIDATES];
      assign branch_next = table_branch_next[mode*CANDIDATES*STATE_W+:CANDIDATES*STATE_W];
      assign pred_valid = table_pred_valid[mode*CANDIDATES+:CANDIDATES];
      assign pred_source = table_pred_source[mode*CANDIDATES*STATE_W+:CANDIDATES*STATE_W];
      assign pred_codes = table_pred_codes[mode*CANDIDATES*SYMBOLS+:CANDIDATES*SYMBOLS];
      assign branch_code = table_branch_code[mode*CANDIDATES*CODE_W+:CANDIDATES*CODE_W];
      assign branch_message = table_branch_message[mode*CANDIDATES*MESSAGE_W+:CANDIDATES*MESSAGE_W];

      pfd_dec_lane #(
          .TAG_W(TAG_W)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_local_n[RST_LANE+index]),
          .flush         (sch_flush),
          .in_valid      (step_valid),
          .in_ready      (step_ready),
          .in_llr        (step_data[0+:LLR_PAIR_W]),
          .in_first      (step_data[LLR_PAIR_W]),
          .in_last       (step_data[LLR_PAIR_W+1]),
          .in_mode       (step_data[SKID_W-1]),
          .in_tag        ({alloc_buffer, step_data[LLR_PAIR_W+2+:USER_W]}),
          .block_allowed (alloc_ready),
          .block_start   (block_start),
          .lane_mode     (mode),
          .lane_idle     (idle),
          .table_ready   (table_ready),
          .branch_valid  (branch_valid),
          .branch_next   (branch_next),
          .branch_code   (branch_code),
          .branch_message(branch_message),
          .pred_valid    (pred_valid),
          .pred_source   (pred_source),
          .pred_codes    (pred_codes),
          .ext_valid     (dec_ext_valid[index]),
          .ext_step      (dec_ext_step[index*STEP_W+:STEP_W]),
          .ext_data      (dec_ext_data[index*LLR_PAIR_W+:LLR_PAIR_W]),
          .ext_tag       (ext_tag),
          .ext_last      (dec_ext_last[index]),
          .ext_app       (dec_app_data[index*APP_BUS_W+:APP_BUS_W]),
          .word_valid    (word_valid),
          .word_index    (word_index),
          .word_data     (word_data),
          .word_tag      (word_tag),
          .word_last     (word_last),
          .word_mode     (word_mode),
          .perr          (lane_perr[index])
      );

      assign dec_ext_user[index*USER_W+:USER_W] = ext_tag[USER_W-1:0];

      // hard decisions and check
      pfd_dec_hd u_hd (
          .clk          (clk),
          .rst_n        (rst_local_n[RST_HD+index]),
          .flush        (sch_flush),
          .alloc_ready  (alloc_ready),
          .alloc_buffer (alloc_buffer),
          .block_start  (block_start),
          .word_valid   (word_valid),
          .word_index   (word_index),
          .word_data    (word_data),
          .word_buffer  (word_tag[TAG_W-1]),
          .word_user    (word_tag[USER_W-1:0]),
          .word_last    (word_last),
          .word_mode    (word_mode),
          .done_valid   (dec_done_valid[index]),
          .done_user    (dec_done_user[index*USER_W+:USER_W]),
          .done_pass    (dec_done_crc[index]),
          .rel_valid    (sch_rel_valid[index]),
          .rel_send     (sch_rel_send[index]),
          .send_valid   (send_valid[index]),
          .send_buffer  (send_buffer[index]),
          .send_user    (send_user[index*USER_W+:USER_W]),
          .send_mode    (send_mode[index]),
          .rd_en        (rd_en[index]),
          .rd_buffer    (rd_buffer[index]),
          .rd_addr      (rd_addr[index*HD_ADDR_W+:HD_ADDR_W]),
          .rd_data      (rd_data[index*PFD_BITS_W+:PFD_BITS_W]),
          .sent_valid   (sent_valid[index]),
          .sent_buffer  (sent_buffer[index]),
          .drop         (sch_dec_drop),
          .flight_valid (flight_valid[index]),
          .flight_buffer(flight_buffer[index]),
          .perr         (hd_perr[index])
      );

      wire unused_lane = idle ^ ext_tag[TAG_W-1];
    end
  endgenerate

  // bit packets
  pfd_dec_bits u_bits (
      .clk               (clk),
      .rst_n             (rst_local_n[RST_BITS]),
      .send_valid        (send_valid),
      .send_buffer       (send_buffer),
      .send_user         (send_user),
      .send_mode         (send_mode),
      .send_header       (sch_rel_header),
      .rd_en             (rd_en),
      .rd_buffer         (rd_buffer),
      .rd_addr           (rd_addr),
      .rd_data           (rd_data),
      .sent_valid        (sent_valid),
      .sent_buffer       (sent_buffer),
      .drop              (sch_dec_drop),
      .flight_valid      (flight_valid),
      .flight_buffer     (flight_buffer),
      .m_axis_bits_tvalid(m_axis_bits_tvalid),
      .m_axis_bits_tready(m_axis_bits_tready),
      .m_axis_bits_tdata (m_axis_bits_tdata),
      .m_axis_bits_tlast (m_axis_bits_tlast),
      .idle              (dec_bits_idle)
  );

  assign dec_bits_valid = m_axis_bits_tvalid;

  // parity errors
  reg perr_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      perr_q <= 1'b0;
    end else begin
      perr_q <= (|lane_perr) || (|hd_perr);
    end
  end

  assign dec_perr = perr_q;

  wire unused_tables = ^table_fail;

endmodule
