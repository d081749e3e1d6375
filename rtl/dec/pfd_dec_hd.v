module pfd_dec_hd (
    clk,
    rst_n,
    flush,
    alloc_ready,
    alloc_buffer,
    block_start,
    word_valid,
    word_index,
    word_data,
    word_buffer,
    word_user,
    word_last,
    word_mode,
    done_valid,
    done_user,
    done_pass,
    rel_valid,
    rel_send,
    send_valid,
    send_buffer,
    send_user,
    send_mode,
    rd_en,
    rd_buffer,
    rd_addr,
    rd_data,
    sent_valid,
    sent_buffer,
    drop,
    flight_valid,
    flight_buffer,
    perr
);

  `include "pfd_defs.vh"

  localparam integer WORD_W = PFD_WIN;
  localparam integer PARTS = PFD_QAM_MESSAGE_W;
  localparam integer LANE_WORD_W = PARTS * WORD_W;
  localparam integer WINDOW_W = PFD_LOG2N - $clog2(PFD_WIN);
  // 1,024 steps of up to 3 message bits
  localparam integer DEPTH = PFD_QPSK_STEPS * 3 / WORD_W;
  localparam integer ADDR_W = $clog2(DEPTH);
  // each buffer is three rows of 32 words, one row per message bit of a 16-QAM step
  localparam integer ROW_DEPTH = PFD_QPSK_STEPS / WORD_W;
  localparam integer ROW_ADDR_W = $clog2(ROW_DEPTH);
  localparam integer ROWS = DEPTH / ROW_DEPTH;
  localparam integer ROW_W = ADDR_W - ROW_ADDR_W;
  localparam integer USER_W = 3;
  localparam integer BUFFERS = 2;
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_FREE = 2'd0;
  localparam [STATE_W-1:0] ST_WRITING = 2'd1;
  localparam [STATE_W-1:0] ST_DECODED = 2'd2;
  localparam [STATE_W-1:0] ST_SENDING = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  output wire alloc_ready;
  output wire alloc_buffer;
  input wire block_start;
  input wire word_valid;
  input wire [WINDOW_W-1:0] word_index;
  input wire [LANE_WORD_W-1:0] word_data;
  input wire word_buffer;
  input wire [USER_W-1:0] word_user;
  input wire word_last;
  input wire word_mode;
  output wire done_valid;
  output wire [USER_W-1:0] done_user;
  output wire done_pass;
  input wire rel_valid;
  input wire rel_send;
  output wire send_valid;
  output wire send_buffer;
  output wire [USER_W-1:0] send_user;
  output wire send_mode;
  input wire rd_en;
  input wire rd_buffer;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WORD_W-1:0] rd_data;
  input wire sent_valid;
  input wire sent_buffer;
  input wire drop;
  input wire flight_valid;
  input wire flight_buffer;
  output wire perr;

  // buffer states and the order in which decoded blocks wait for their decision
  reg [STATE_W-1:0] state_q[0:BUFFERS-1];
  reg [USER_W-1:0] user_q[0:BUFFERS-1];
  reg [BUFFERS-1:0] mode_q;
  reg [1:0] waiting_q;
  reg waiting_first_q;
  reg waiting_second_q;
  reg last_buffer_q;
  reg [USER_W-1:0] last_user_q;

  // flush copy of this lane's buffers
  reg flush_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  wire crc_done;
  wire crc_pass;
  wire decision_buffer = waiting_first_q;
  wire free0 = state_q[0] == ST_FREE;
  wire free1 = state_q[1] == ST_FREE;
  wire [BUFFERS-1:0] flight_mask = {flight_valid && flight_buffer, flight_valid && !flight_buffer};

  integer buffer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        state_q[buffer] <= ST_FREE;
        user_q[buffer]  <= {USER_W{1'b0}};
      end
      waiting_q        <= 2'd0;
      waiting_first_q  <= 1'b0;
      waiting_second_q <= 1'b0;
      last_buffer_q    <= 1'b0;
      last_user_q      <= {USER_W{1'b0}};
      mode_q           <= {BUFFERS{1'b0}};
    end else if (flush_q) begin
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        state_q[buffer] <= ST_FREE;
        user_q[buffer]  <= {USER_W{1'b0}};
      end
      waiting_q        <= 2'd0;
      waiting_first_q  <= 1'b0;
      waiting_second_q <= 1'b0;
      last_buffer_q    <= 1'b0;
      last_user_q      <= {USER_W{1'b0}};
      mode_q           <= {BUFFERS{1'b0}};
    end else begin
      if (block_start) begin
        state_q[alloc_buffer] <= ST_WRITING;
      end

      if (word_valid && word_last) begin
        last_buffer_q <= word_buffer;
        last_user_q <= word_user;
        user_q[word_buffer] <= word_user;
        mode_q[word_buffer] <= word_mode;
      end

      if (crc_done) begin
        state_q[last_buffer_q] <= ST_DECODED;
      end

      if (rel_valid) begin
        state_q[decision_buffer] <= rel_send && !drop ? ST_SENDING : ST_FREE;
      end

      // decision queue, at most one entry waits while a block completes
      if (crc_done && (waiting_q == 2'd0 || (waiting_q == 2'd1 && rel_valid))) begin
        waiting_first_q <= last_buffer_q;
      end else if (rel_valid) begin
        waiting_first_q <= waiting_second_q;
      end
      if (crc_done) begin
        waiting_second_q <= last_buffer_q;
      end

      if (sent_valid) begin
        state_q[sent_buffer] <= ST_FREE;
      end

      // a drop frees every buffer waiting to send, all but the packet on the port
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        if (drop && state_q[buffer] == ST_SENDING && !flight_mask[buffer]) begin
          state_q[buffer] <= ST_FREE;
        end
      end

      if (crc_done && !rel_valid) begin
        waiting_q <= waiting_q + 1'b1;
      end else if (rel_valid && !crc_done) begin
        waiting_q <= waiting_q - 1'b1;
      end
    end
  end

  // check
  pfd_dec_crc u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush_q),
      .word_valid(word_valid),
      .word_first(word_index == {WINDOW_W{1'b0}}),
      .word_last (word_last),
      .word_mode (word_mode),
      .word_data (word_data),
      .done_valid(crc_done),
      .done_pass (crc_pass)
  );

  // a 16-QAM window word fills three buffer words, written in consecutive cycles
  reg  [         1:0] spill_count_q;
  reg  [2*WORD_W-1:0] spill_data_q;
  reg  [  ADDR_W-1:0] spill_addr_q;
  reg                 spill_buffer_q;
  wire [  ADDR_W-1:0] word_addr = {{(ADDR_W - WINDOW_W) {1'b0}}, word_index};
  wire [  ADDR_W-1:0] first_addr = word_mode ? (word_addr << 1) + word_addr : word_addr;
  wire                write_valid = word_valid || spill_count_q != 2'd0;
  wire [  ADDR_W-1:0] write_addr = word_valid ? first_addr : spill_addr_q;
  wire [  WORD_W-1:0] write_data = word_valid ? word_data[WORD_W-1:0] : spill_data_q[WORD_W-1:0];
  wire                write_buffer = word_valid ? word_buffer : spill_buffer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_count_q <= 2'd0;
    end else if (flush_q) begin
      spill_count_q <= 2'd0;
    end else if (word_valid) begin
      spill_count_q <= word_mode ? 2'd2 : 2'd0;
    end else if (spill_count_q != 2'd0) begin
      spill_count_q <= spill_count_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (word_valid) begin
      spill_data_q   <= word_data[LANE_WORD_W-1:WORD_W];
      spill_addr_q   <= first_addr + 1'b1;
      spill_buffer_q <= word_buffer;
    end else if (spill_count_q != 2'd0) begin
      spill_data_q <= spill_data_q >> WORD_W;
      spill_addr_q <= spill_addr_q + 1'b1;
    end
  end

  // Buffers. A buffer is split into rows of a power-of-two depth, so that no read index can pass
  // the end of its array. Row 3 does not exist, and a read of it returns row 2.
  wire [BUFFERS*ROWS*WORD_W-1:0] row_rdata;
  wire [     BUFFERS*ROWS-1:0] row_perr;
  reg                          rd_buffer_q;
  reg  [            ROW_W-1:0] rd_row_q;

  genvar index;
  genvar row;
  generate
    if (ROWS * ROW_DEPTH != DEPTH || ROWS > (1 << ROW_W)) begin : g_error_rows
      pfd_dec_hd_rows_do_not_fit u_error ();
    end

    for (index = 0; index < BUFFERS; index = index + 1) begin : g_buffer
      wire write = write_valid && (write_buffer == index);
      wire read = rd_en && (rd_buffer == index);
      wire [ADDR_W-1:0] addr = write ? write_addr : rd_addr;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        pfd_ram_sp #(
            .DEPTH(ROW_DEPTH),
            .WIDTH(WORD_W)
        ) u_ram (
            .clk  (clk),
            .rst_n(rst_n),
            .en   ((write || read) && addr[ADDR_W-1:ROW_ADDR_W] == row),
            .we   (write),
            .addr (addr[ROW_ADDR_W-1:0]),
            .wdata(write_data),
            .rdata(row_rdata[(index*ROWS+row)*WORD_W+:WORD_W]),
            .perr (row_perr[index*ROWS+row])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buffer_q <= 1'b0;
      rd_row_q    <= {ROW_W{1'b0}};
    end else if (rd_en) begin
      rd_buffer_q <= rd_buffer;
      rd_row_q    <= rd_addr[ADDR_W-1:ROW_ADDR_W];
    end
  end

  wire [ROWS*WORD_W-1:0] read_rows = row_rdata[rd_buffer_q*ROWS*WORD_W+:ROWS*WORD_W];
  reg  [     WORD_W-1:0] read_data;
  integer                read_index;

  always @* begin
    read_data = read_rows[(ROWS-1)*WORD_W+:WORD_W];
    for (read_index = 0; read_index < ROWS - 1; read_index = read_index + 1) begin
      if (rd_row_q == read_index[ROW_W-1:0]) begin
        read_data = read_rows[read_index*WORD_W+:WORD_W];
      end
    end
  end

  assign alloc_ready  = free0 || free1;
  assign alloc_buffer = !free0;
  assign done_valid   = crc_done && !flush_q;
  assign done_user    = last_user_q;
  assign done_pass    = crc_pass;
  assign send_valid   = rel_valid && rel_send && !flush_q;
  assign send_buffer  = decision_buffer;
  assign send_user    = user_q[decision_buffer];
  assign send_mode    = mode_q[decision_buffer];
  assign rd_data      = read_data;
  assign perr         = |row_perr;

endmodule
