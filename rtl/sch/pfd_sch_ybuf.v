module pfd_sch_ybuf (
    clk,
    rst_n,
    clear,
    ic_y_valid,
    ic_y_pos,
    ic_y_data,
    inv_stream_user,
    inv_hold,
    inv_hold_release,
    inv_read_start,
    inv_read_user,
    inv_read_busy,
    inv_last_ok,
    sh_bus,
    sch_inv_valid,
    sch_inv_data,
    sch_inv_last,
    sch_inv_sh,
    fft_inv_valid,
    fft_inv_addr,
    fft_inv_last,
    out_user,
    perr
);

  `include "pfd_defs.vh"

  localparam integer POS_W = PFD_LOG2N;
  localparam integer BEAT_W = PFD_LOG2N - 1;
  localparam integer USER_W = 3;
  localparam integer Y_SAMPLE_W = 2 * PFD_Y_W;
  localparam integer Y_WORD_W = PFD_NU * PFD_YPAIR_W;
  localparam integer Y_DEPTH = PFD_N / 2;

  localparam [POS_W-1:0] LAST_POS = {POS_W{1'b1}};
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire ic_y_valid;
  input wire [POS_W-1:0] ic_y_pos;
  input wire [PFD_Y_BUS_W-1:0] ic_y_data;
  input wire [USER_W-1:0] inv_stream_user;
  output wire inv_hold;
  input wire inv_hold_release;
  input wire inv_read_start;
  input wire [USER_W-1:0] inv_read_user;
  output wire inv_read_busy;
  output wire inv_last_ok;
  input wire [PFD_SH_BUS_W-1:0] sh_bus;
  output reg sch_inv_valid;
  output reg [PFD_YPAIR_W-1:0] sch_inv_data;
  output reg sch_inv_last;
  output reg [PFD_SHIFT_W-1:0] sch_inv_sh;
  input wire fft_inv_valid;
  input wire [BEAT_W-1:0] fft_inv_addr;
  input wire fft_inv_last;
  output wire [USER_W-1:0] out_user;
  output wire perr;

  integer user;

  // combiner output, two positions of every user a word
  reg [PFD_Y_BUS_W-1:0] y_even_q;
  reg [Y_WORD_W-1:0] y_word;

  always @* begin
    for (user = 0; user < PFD_NU; user = user + 1) begin
      y_word[user*PFD_YPAIR_W+:PFD_YPAIR_W] = {
        ic_y_data[user*Y_SAMPLE_W+:Y_SAMPLE_W], y_even_q[user*Y_SAMPLE_W+:Y_SAMPLE_W]
      };
    end
  end

  always @(posedge clk) begin
    if (ic_y_valid && !ic_y_pos[0]) begin
      y_even_q <= ic_y_data;
    end
  end

  wire y_write = ic_y_valid && ic_y_pos[0];
  wire stream_beat = y_write && (ic_y_pos != LAST_POS);
  wire stream_last = y_write && (ic_y_pos == LAST_POS);

  // inverse input from the buffer; a last beat waits until the engine has taken the previous shift
  reg read_busy_q;
  reg [BEAT_W-1:0] read_addr_q;
  reg [USER_W-1:0] read_user_q;
  reg read_s1;
  reg read_last_s1;
  reg hold_q;
  reg [1:0] out_count_q;
  reg out_started_q;
  reg [USER_W-1:0] out_user_q[0:1];

  wire last_ok = (out_count_q == 2'd0) || ((out_count_q == 2'd1) && out_started_q);
  wire read_issue = read_busy_q && ((read_addr_q != LAST_BEAT) || last_ok) && !clear;
  wire [Y_WORD_W-1:0] y_rdata;
  wire y_perr;

  pfd_ram_sp #(
      .DEPTH(Y_DEPTH),
      .WIDTH(Y_WORD_W)
  ) u_y_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (y_write || read_issue),
      .we   (y_write),
      .addr (y_write ? ic_y_pos[POS_W-1:1] : read_addr_q),
      .wdata(y_word),
      .rdata(y_rdata),
      .perr (y_perr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q  <= 1'b0;
      read_addr_q  <= {BEAT_W{1'b0}};
      read_user_q  <= {USER_W{1'b0}};
      read_s1      <= 1'b0;
      read_last_s1 <= 1'b0;
    end else if (clear) begin
      read_busy_q  <= 1'b0;
      read_s1      <= 1'b0;
      read_last_s1 <= 1'b0;
    end else begin
      if (inv_read_start) begin
        read_busy_q <= 1'b1;
        read_addr_q <= {BEAT_W{1'b0}};
        read_user_q <= inv_read_user;
      end else if (read_issue) begin
        read_addr_q <= read_addr_q + 1'b1;
        if (read_addr_q == LAST_BEAT) begin
          read_busy_q <= 1'b0;
        end
      end
      read_s1      <= read_issue;
      read_last_s1 <= read_issue && (read_addr_q == LAST_BEAT);
    end
  end

  wire [USER_W-1:0] last_user = read_s1 ? read_user_q : inv_stream_user;
  wire send_last = (read_s1 && read_last_s1) || inv_hold_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_inv_valid <= 1'b0;
      sch_inv_last  <= 1'b0;
      sch_inv_sh    <= {PFD_SHIFT_W{1'b0}};
      hold_q        <= 1'b0;
    end else if (clear) begin
      sch_inv_valid <= 1'b0;
      sch_inv_last  <= 1'b0;
      hold_q        <= 1'b0;
    end else begin
      sch_inv_valid <= stream_beat || read_s1 || inv_hold_release;
      sch_inv_last  <= send_last;
      if (stream_last) begin
        hold_q <= 1'b1;
      end else if (inv_hold_release) begin
        hold_q <= 1'b0;
      end
      if (send_last) begin
        sch_inv_sh <= sh_bus[last_user*PFD_SHIFT_W+:PFD_SHIFT_W];
      end
    end
  end

  // users of the transforms whose output is pending, oldest first
  wire out_pop = fft_inv_valid && fft_inv_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q   <= 2'd0;
      out_started_q <= 1'b0;
      out_user_q[0] <= {USER_W{1'b0}};
      out_user_q[1] <= {USER_W{1'b0}};
    end else if (clear) begin
      out_count_q   <= 2'd0;
      out_started_q <= 1'b0;
    end else begin
      if (out_pop) begin
        out_started_q <= 1'b0;
      end else if (fft_inv_valid && (fft_inv_addr == {BEAT_W{1'b0}})) begin
        out_started_q <= 1'b1;
      end
      if (send_last && out_pop) begin
        out_user_q[0] <= (out_count_q == 2'd2) ? out_user_q[1] : last_user;
        out_user_q[1] <= last_user;
      end else if (send_last) begin
        out_user_q[out_count_q[0]] <= last_user;
        out_count_q <= out_count_q + 1'b1;
      end else if (out_pop) begin
        out_user_q[0] <= out_user_q[1];
        out_count_q   <= out_count_q - 1'b1;
      end
    end
  end

  assign out_user = out_user_q[0];

  always @(posedge clk) begin
    if (y_write) begin
      sch_inv_data <= y_word[inv_stream_user*PFD_YPAIR_W+:PFD_YPAIR_W];
    end else if (read_s1) begin
      sch_inv_data <= y_rdata[read_user_q*PFD_YPAIR_W+:PFD_YPAIR_W];
    end
  end

  assign inv_hold = hold_q;
  assign inv_read_busy = read_busy_q;
  assign inv_last_ok = last_ok;
  assign perr = y_perr;

endmodule
