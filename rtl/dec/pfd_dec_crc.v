module pfd_dec_crc (
    clk,
    rst_n,
    flush,
    word_valid,
    word_first,
    word_last,
    word_mode,
    word_data,
    done_valid,
    done_pass
);

  `include "pfd_defs.vh"

  localparam integer WORD_W = PFD_WIN * PFD_QAM_MESSAGE_W;
  localparam integer BYTE_W = 8;
  localparam integer BYTES = WORD_W / BYTE_W;
  localparam integer BYTE_INDEX_W = $clog2(BYTES);
  localparam integer QPSK_BYTE_LAST_VALUE = PFD_WIN / BYTE_W - 1;
  localparam integer QAM_BYTE_LAST_VALUE = BYTES - 1;
  localparam [BYTE_INDEX_W-1:0] QPSK_BYTE_LAST = QPSK_BYTE_LAST_VALUE[BYTE_INDEX_W-1:0];
  localparam [BYTE_INDEX_W-1:0] QAM_BYTE_LAST = QAM_BYTE_LAST_VALUE[BYTE_INDEX_W-1:0];
  // message bits in the last word of a block (QPSK bits 992 to 1021, 16-QAM bits 2,976 to 3,065)
  localparam integer QPSK_LAST_WORD_BITS = PFD_QPSK_MSG_BITS - (PFD_QPSK_STEPS - PFD_WIN);
  localparam integer QAM_LAST_WORD_BITS = PFD_QAM_MSG_BITS - (PFD_QPSK_STEPS - PFD_WIN) *
      PFD_QAM_MESSAGE_W;
  localparam integer CRC_INIT_VALUE = PFD_CRC_INIT;
  localparam integer CRC_POLY_VALUE = PFD_CRC_POLY;
  localparam [PFD_CRC_W-1:0] CRC_INIT = CRC_INIT_VALUE[PFD_CRC_W-1:0];
  localparam [PFD_CRC_W-1:0] CRC_POLY = CRC_POLY_VALUE[PFD_CRC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire word_valid;
  input wire word_first;
  input wire word_last;
  input wire word_mode;
  input wire [WORD_W-1:0] word_data;
  output wire done_valid;
  output wire done_pass;

  // one byte per cycle, lowest bit (first message bit) first
  reg                        busy_q;
  reg                        last_q;
  reg                        done_q;
  reg                        pass_q;
  reg                        mode_q;
  reg     [BYTE_INDEX_W-1:0] byte_index_q;
  reg     [      WORD_W-1:0] shift_q;
  reg     [   PFD_CRC_W-1:0] crc_q;
  reg     [   PFD_CRC_W-1:0] crc_next;

  integer                    bit_index;

  always @* begin
    crc_next = crc_q;
    for (bit_index = 0; bit_index < BYTE_W; bit_index = bit_index + 1) begin
      if (!last_q || (byte_index_q * BYTE_W + bit_index) <
          (mode_q ? QAM_LAST_WORD_BITS : QPSK_LAST_WORD_BITS)) begin
        if (crc_next[PFD_CRC_W-1] ^ shift_q[bit_index]) begin
          crc_next = {crc_next[PFD_CRC_W-2:0], 1'b0} ^ CRC_POLY;
        end else begin
          crc_next = {crc_next[PFD_CRC_W-2:0], 1'b0};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      last_q       <= 1'b0;
      done_q       <= 1'b0;
      pass_q       <= 1'b0;
      mode_q       <= 1'b0;
      byte_index_q <= {BYTE_INDEX_W{1'b0}};
      shift_q      <= {WORD_W{1'b0}};
      crc_q        <= CRC_INIT;
    end else if (flush) begin
      busy_q       <= 1'b0;
      last_q       <= 1'b0;
      done_q       <= 1'b0;
      pass_q       <= 1'b0;
      mode_q       <= 1'b0;
      byte_index_q <= {BYTE_INDEX_W{1'b0}};
      shift_q      <= {WORD_W{1'b0}};
      crc_q        <= CRC_INIT;
    end else begin
      done_q <= 1'b0;
      if (word_valid) begin
        busy_q       <= 1'b1;
        last_q       <= word_last;
        mode_q       <= word_mode;
        byte_index_q <= {BYTE_INDEX_W{1'b0}};
        shift_q      <= word_data;
        if (word_first) begin
          crc_q <= CRC_INIT;
        end
      end else if (busy_q) begin
        crc_q        <= crc_next;
        shift_q      <= shift_q >> BYTE_W;
        byte_index_q <= byte_index_q + 1'b1;
        if (byte_index_q == (mode_q ? QAM_BYTE_LAST : QPSK_BYTE_LAST)) begin
          busy_q <= 1'b0;
          done_q <= last_q;
          pass_q <= crc_next == {PFD_CRC_W{1'b0}};
        end
      end
    end
  end

  assign done_valid = done_q;
  assign done_pass  = pass_q;

endmodule
