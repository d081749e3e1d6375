module pfd_dec_bits (
    clk,
    rst_n,
    send_valid,
    send_buffer,
    send_user,
    send_mode,
    send_header,
    rd_en,
    rd_buffer,
    rd_addr,
    rd_data,
    sent_valid,
    sent_buffer,
    drop,
    flight_valid,
    flight_buffer,
    m_axis_bits_tvalid,
    m_axis_bits_tready,
    m_axis_bits_tdata,
    m_axis_bits_tlast,
    idle
);

  `include "pfd_defs.vh"

  localparam integer LANES = 2;
  localparam integer USER_W = 3;
  localparam integer WORD_W = PFD_BITS_W;
  localparam integer ADDR_W = 7;
  localparam integer QPSK_WORDS = (PFD_QPSK_PAYLOAD_BITS + WORD_W - 1) / WORD_W;
  localparam integer QAM_WORDS = (PFD_QAM_PAYLOAD_BITS + WORD_W - 1) / WORD_W;
  localparam integer QPSK_LAST_BITS = PFD_QPSK_PAYLOAD_BITS - (QPSK_WORDS - 1) * WORD_W;
  localparam integer QAM_LAST_BITS = PFD_QAM_PAYLOAD_BITS - (QAM_WORDS - 1) * WORD_W;
  localparam integer COUNT_W = ADDR_W;
  localparam integer QPSK_COUNT_LAST_VALUE = QPSK_WORDS - 1;
  localparam integer QAM_COUNT_LAST_VALUE = QAM_WORDS - 1;
  localparam [COUNT_W-1:0] QPSK_COUNT_LAST = QPSK_COUNT_LAST_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] QAM_COUNT_LAST = QAM_COUNT_LAST_VALUE[COUNT_W-1:0];
  localparam [WORD_W-1:0] QPSK_LAST_MASK = {WORD_W{1'b1}} >> (WORD_W - QPSK_LAST_BITS);
  localparam [WORD_W-1:0] QAM_LAST_MASK = {WORD_W{1'b1}} >> (WORD_W - QAM_LAST_BITS);
  // release queue: each lane holds at most two packets
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_W = 2;
  localparam integer ENTRY_W = 3 + WORD_W;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_DEPTH[FIFO_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] send_valid;
  input wire [LANES-1:0] send_buffer;
  input wire [LANES*USER_W-1:0] send_user;
  input wire [LANES-1:0] send_mode;
  input wire [LANES*WORD_W-1:0] send_header;
  output wire [LANES-1:0] rd_en;
  output wire [LANES-1:0] rd_buffer;
  output wire [LANES*ADDR_W-1:0] rd_addr;
  input wire [LANES*WORD_W-1:0] rd_data;
  output wire [LANES-1:0] sent_valid;
  output wire [LANES-1:0] sent_buffer;
  input wire drop;
  output wire [LANES-1:0] flight_valid;
  output wire [LANES-1:0] flight_buffer;
  output wire m_axis_bits_tvalid;
  input wire m_axis_bits_tready;
  output wire [WORD_W-1:0] m_axis_bits_tdata;
  output wire m_axis_bits_tlast;
  output wire idle;

  // release order, lower user first when both lanes release in one cycle
  wire [ENTRY_W-1:0] entry0 = {1'b0, send_buffer[0], send_mode[0], send_header[0+:WORD_W]};
  wire [ENTRY_W-1:0] entry1 = {1'b1, send_buffer[1], send_mode[1], send_header[WORD_W+:WORD_W]};
  wire lane1_first = send_user[USER_W+:USER_W] < send_user[0+:USER_W];
  wire both = send_valid[0] && send_valid[1];
  wire [ENTRY_W-1:0] push_first = (both && lane1_first) || !send_valid[0] ? entry1 : entry0;
  wire [ENTRY_W-1:0] push_second = lane1_first ? entry0 : entry1;

  reg [ENTRY_W-1:0] queue_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] queue_head_q;
  reg [QUEUE_W:0] queue_count_q;
  wire [QUEUE_W-1:0] queue_tail = queue_head_q + queue_count_q[QUEUE_W-1:0];
  wire [ENTRY_W-1:0] queue_front = queue_q[queue_head_q];
  wire queue_empty = queue_count_q == {(QUEUE_W + 1) {1'b0}};
  wire [1:0] pushes = {1'b0, send_valid[0]} + {1'b0, send_valid[1]};
  wire pop;

  always @(posedge clk) begin
    if (send_valid != 2'b00) begin
      queue_q[queue_tail] <= push_first;
    end
    if (both) begin
      queue_q[queue_tail+1'b1] <= push_second;
    end
  end

  // a drop empties the queue, including the packets released in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= {QUEUE_W{1'b0}};
      queue_count_q <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      if (drop) begin
        queue_count_q <= {(QUEUE_W + 1) {1'b0}};
      end else begin
        queue_count_q <= queue_count_q + {1'b0, pushes} - {{QUEUE_W{1'b0}}, pop};
      end
    end
  end

  // packet reader: header, then the payload words from the lane's buffer
  localparam integer PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_IDLE = 2'd0;
  localparam [PHASE_W-1:0] PH_HEADER = 2'd1;
  localparam [PHASE_W-1:0] PH_PAYLOAD = 2'd2;

  reg [PHASE_W-1:0] phase_q;
  reg lane_q;
  reg buffer_q;
  reg mode_q;
  reg [WORD_W-1:0] header_q;
  reg [COUNT_W-1:0] count_q;
  reg pending_q;
  reg pending_header_q;
  reg pending_last_q;
  reg pending_lane_q;

  wire fifo_in_ready;
  wire fifo_out_valid;
  wire [WORD_W:0] fifo_out_data;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire fifo_pop = fifo_out_valid && m_axis_bits_tready;

  // A header enters the FIFO only once the FIFO drains, so it is valid on the port in the cycle
  // after its write and a drop never has to take words back out of the FIFO. This leaves one
  // idle cycle between packets.
  wire fifo_clear = fifo_count == {FIFO_COUNT_W{1'b0}}
      || (fifo_count == {{(FIFO_COUNT_W - 1) {1'b0}}, 1'b1} && fifo_pop);

  // the packet being read is dropped while its header has not been on the port
  wire unshown = phase_q == PH_HEADER || (phase_q == PH_PAYLOAD && pending_header_q);
  wire drop_reader = drop && unshown;

  // a word is requested only while the FIFO has room for it besides the word in flight
  wire room = fifo_count + {{(FIFO_COUNT_W - 1) {1'b0}}, pending_q} < FIFO_FULL;
  wire issue_header = phase_q == PH_HEADER && !pending_q && fifo_clear && !drop;
  wire issue_word = phase_q == PH_PAYLOAD && room && !drop_reader;
  wire issue_last = issue_word && count_q == (mode_q ? QAM_COUNT_LAST : QPSK_COUNT_LAST);

  assign pop = phase_q == PH_IDLE && !queue_empty && !drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q          <= PH_IDLE;
      lane_q           <= 1'b0;
      buffer_q         <= 1'b0;
      mode_q           <= 1'b0;
      header_q         <= {WORD_W{1'b0}};
      count_q          <= {COUNT_W{1'b0}};
      pending_q        <= 1'b0;
      pending_header_q <= 1'b0;
      pending_last_q   <= 1'b0;
      pending_lane_q   <= 1'b0;
    end else begin
      pending_q        <= issue_header || issue_word;
      pending_header_q <= issue_header;
      pending_last_q   <= issue_last;
      pending_lane_q   <= lane_q;
      if (drop_reader) begin
        phase_q <= PH_IDLE;
      end else begin
        case (phase_q)
          PH_IDLE: begin
            if (pop) begin
              phase_q  <= PH_HEADER;
              lane_q   <= queue_front[ENTRY_W-1];
              buffer_q <= queue_front[ENTRY_W-2];
              mode_q   <= queue_front[ENTRY_W-3];
              header_q <= queue_front[WORD_W-1:0];
            end
          end
          PH_HEADER: begin
            if (issue_header) begin
              phase_q <= PH_PAYLOAD;
              count_q <= {COUNT_W{1'b0}};
            end
          end
          default: begin
            if (issue_word) begin
              count_q <= count_q + 1'b1;
              if (issue_last) begin
                phase_q <= PH_IDLE;
              end
            end
          end
        endcase
      end
    end
  end

  wire [WORD_W-1:0] payload = rd_data[pending_lane_q*WORD_W+:WORD_W] &
      (pending_last_q ? (mode_q ? QAM_LAST_MASK : QPSK_LAST_MASK) : {WORD_W{1'b1}});
  wire [WORD_W-1:0] fifo_word = pending_header_q ? header_q : payload;

  pfd_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(WORD_W + 1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pending_q && !(drop && pending_header_q)),
      .in_ready (fifo_in_ready),
      .in_data  ({pending_last_q, fifo_word}),
      .out_valid(fifo_out_valid),
      .out_ready(m_axis_bits_tready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign rd_en[lane] = issue_word && lane_q == lane;
      assign rd_buffer[lane] = buffer_q;
      assign rd_addr[lane*ADDR_W+:ADDR_W] = count_q;
      assign sent_valid[lane] = issue_last && lane_q == lane;
      assign sent_buffer[lane] = buffer_q;
      assign flight_valid[lane] = phase_q == PH_PAYLOAD && !unshown && lane_q == lane;
      assign flight_buffer[lane] = buffer_q;
    end
  endgenerate

  assign m_axis_bits_tvalid = fifo_out_valid;
  assign m_axis_bits_tdata = fifo_out_data[WORD_W-1:0];
  assign m_axis_bits_tlast = fifo_out_data[WORD_W];
  assign idle = queue_empty && phase_q == PH_IDLE && !pending_q && !fifo_out_valid;

  wire unused_fifo_ready = fifo_in_ready;

endmodule
