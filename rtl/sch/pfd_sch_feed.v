module pfd_sch_feed (
    clk,
    rst_n,
    head_desc,
    clear,
    pass_start,
    job_end,
    next_running,
    var_bus,
    q0_bus,
    sh_bus,
    q0_seen,
    sh_seen,
    sch_ctx_valid,
    sch_ctx_user,
    sch_ctx_mode,
    sch_ctx_q0,
    sch_ctx_var,
    sch_ctx_sh,
    sch_assign_valid,
    sch_assign_user,
    sch_assign_lane,
    sch_assign_bank,
    sch_assign_mode,
    ilv_assign_ready,
    inv_stream_user,
    inv_hold,
    inv_hold_release,
    inv_read_start,
    inv_read_user,
    inv_read_busy,
    inv_last_ok,
    feed_done
);

  `include "pfd_defs.vh"

  parameter integer USERS = PFD_NU;
  parameter integer CONTEXT_LATENCY = PFD_MAP_CTX_LATENCY;

  localparam integer VAR_BUS_W = USERS * PFD_VAR_W;
  localparam integer Q0_BUS_W = USERS * PFD_GAIN_W;
  localparam integer SH_BUS_W = USERS * PFD_SHIFT_W;

  localparam integer USER_W = 3;
  localparam integer BANK_W = 4;
  localparam integer AGE_W = 5;

  localparam [AGE_W-1:0] CONTEXT_WAIT = CONTEXT_LATENCY[AGE_W-1:0];

  // inverse feed states
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_FIRST = 3'd1;
  localparam [2:0] F_HOLD = 3'd2;
  localparam [2:0] F_NEXT = 3'd3;
  localparam [2:0] F_ASSIGN = 3'd4;
  localparam [2:0] F_START = 3'd5;
  localparam [2:0] F_DONE = 3'd6;

  // context states
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_WAIT = 2'd1;
  localparam [1:0] C_LOAD = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [PFD_DESC_W-1:0] head_desc;
  input wire clear;
  input wire pass_start;
  input wire job_end;
  input wire [USERS-1:0] next_running;
  input wire [VAR_BUS_W-1:0] var_bus;
  input wire [Q0_BUS_W-1:0] q0_bus;
  input wire [SH_BUS_W-1:0] sh_bus;
  input wire q0_seen;
  input wire sh_seen;
  output reg sch_ctx_valid;
  output reg [USER_W-1:0] sch_ctx_user;
  output reg sch_ctx_mode;
  output reg [PFD_GAIN_W-1:0] sch_ctx_q0;
  output reg [PFD_VAR_W-1:0] sch_ctx_var;
  output reg [PFD_SHIFT_W-1:0] sch_ctx_sh;
  output wire sch_assign_valid;
  output reg [USER_W-1:0] sch_assign_user;
  output reg sch_assign_lane;
  output reg [BANK_W-1:0] sch_assign_bank;
  output reg sch_assign_mode;
  input wire ilv_assign_ready;
  output wire [USER_W-1:0] inv_stream_user;
  input wire inv_hold;
  output wire inv_hold_release;
  output wire inv_read_start;
  output wire [USER_W-1:0] inv_read_user;
  input wire inv_read_busy;
  input wire inv_last_ok;
  output wire feed_done;

  function [USER_W-1:0] lowest_user;
    input [USERS-1:0] mask;
    integer position;
    begin
      lowest_user = {USER_W{1'b0}};
      for (position = USERS - 1; position >= 0; position = position - 1) begin
        if (mask[position]) begin
          lowest_user = position[USER_W-1:0];
        end
      end
    end
  endfunction

  // descriptor fields of the head job
  reg [USERS*BANK_W-1:0] job_banks;
  reg [USERS-1:0] job_modes;
  integer user;

  always @* begin
    for (user = 0; user < USERS; user = user + 1) begin
      job_banks[user*BANK_W+:BANK_W] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_BANK+:BANK_W];
      job_modes[user] = head_desc[PFD_D_USER0+user*PFD_D_USER_W+PFD_D_U_MODE];
    end
  end

  reg [2:0] feed_q;
  reg [1:0] ctx_state_q;

  // contexts for the time pass, first iterating user first
  reg [USERS-1:0] ctx_left_q;
  reg [AGE_W-1:0] ctx_age_q;
  reg ctx_started_q;
  wire [USER_W-1:0] ctx_pick = lowest_user(ctx_left_q);
  wire ctx_load = (ctx_state_q == C_LOAD) && !clear;
  wire ctx_ready = ctx_started_q && (ctx_age_q >= CONTEXT_WAIT);

  // inverse feed and lane assignment in user order
  reg [USERS-1:0] feed_left_q;
  reg [USER_W-1:0] stream_user_q;
  wire assigning = (feed_q == F_FIRST) || (feed_q == F_ASSIGN);
  wire assign_take = assigning && ilv_assign_ready && !clear;
  wire hold_release = (feed_q == F_HOLD) && inv_hold && ctx_ready && inv_last_ok && !clear;
  wire [USER_W-1:0] feed_pick = lowest_user(feed_left_q);
  wire [USER_W-1:0] first_user = lowest_user(next_running);

  // context loads once the gains and shifts are final
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q   <= C_IDLE;
      ctx_left_q    <= {USERS{1'b0}};
      ctx_age_q     <= {AGE_W{1'b0}};
      ctx_started_q <= 1'b0;
      sch_ctx_valid <= 1'b0;
      sch_ctx_user  <= {USER_W{1'b0}};
      sch_ctx_mode  <= 1'b0;
      sch_ctx_q0    <= {PFD_GAIN_W{1'b0}};
      sch_ctx_var   <= {PFD_VAR_W{1'b0}};
      sch_ctx_sh    <= {PFD_SHIFT_W{1'b0}};
    end else begin
      sch_ctx_valid <= ctx_load;
      if (ctx_started_q && (ctx_age_q != {AGE_W{1'b1}})) begin
        ctx_age_q <= ctx_age_q + 1'b1;
      end
      if (clear) begin
        ctx_state_q   <= C_IDLE;
        ctx_left_q    <= {USERS{1'b0}};
        ctx_age_q     <= {AGE_W{1'b0}};
        ctx_started_q <= 1'b0;
      end else if (pass_start) begin
        ctx_state_q   <= C_WAIT;
        ctx_left_q    <= next_running;
        ctx_age_q     <= {AGE_W{1'b0}};
        ctx_started_q <= 1'b0;
      end else begin
        case (ctx_state_q)
          C_WAIT: begin
            if (q0_seen && sh_seen) begin
              ctx_state_q <= C_LOAD;
            end
          end
          C_LOAD: begin
            ctx_started_q <= 1'b1;
            ctx_left_q[ctx_pick] <= 1'b0;
            if (ctx_left_q == ({{(USERS - 1) {1'b0}}, 1'b1} << ctx_pick)) begin
              ctx_state_q <= C_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
      if (ctx_load) begin
        sch_ctx_user <= ctx_pick;
        sch_ctx_mode <= job_modes[ctx_pick];
        sch_ctx_q0   <= q0_bus[ctx_pick*PFD_GAIN_W+:PFD_GAIN_W];
        sch_ctx_var  <= var_bus[ctx_pick*PFD_VAR_W+:PFD_VAR_W];
        sch_ctx_sh   <= sh_bus[ctx_pick*PFD_SHIFT_W+:PFD_SHIFT_W];
      end
    end
  end

  // inverse feed: the first user streams during the pass, the others follow from Y
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q          <= F_IDLE;
      feed_left_q     <= {USERS{1'b0}};
      stream_user_q   <= {USER_W{1'b0}};
      sch_assign_user <= {USER_W{1'b0}};
      sch_assign_lane <= 1'b0;
      sch_assign_bank <= {BANK_W{1'b0}};
      sch_assign_mode <= 1'b0;
    end else begin
      if (clear) begin
        feed_q      <= F_IDLE;
        feed_left_q <= {USERS{1'b0}};
      end else if (pass_start) begin
        feed_q          <= F_FIRST;
        feed_left_q     <= next_running & ~({{(USERS - 1) {1'b0}}, 1'b1} << first_user);
        stream_user_q   <= first_user;
        sch_assign_user <= first_user;
        sch_assign_lane <= 1'b0;
        sch_assign_bank <= job_banks[first_user*BANK_W+:BANK_W];
        sch_assign_mode <= job_modes[first_user];
      end else begin
        case (feed_q)
          F_FIRST: begin
            if (assign_take) begin
              feed_q <= F_HOLD;
            end
          end
          F_HOLD: begin
            if (hold_release) begin
              feed_q <= F_NEXT;
            end
          end
          F_NEXT: begin
            if (feed_left_q == {USERS{1'b0}}) begin
              feed_q <= F_DONE;
            end else begin
              feed_q <= F_ASSIGN;
              feed_left_q[feed_pick] <= 1'b0;
              sch_assign_user <= feed_pick;
              sch_assign_lane <= !sch_assign_lane;
              sch_assign_bank <= job_banks[feed_pick*BANK_W+:BANK_W];
              sch_assign_mode <= job_modes[feed_pick];
            end
          end
          F_ASSIGN: begin
            if (assign_take) begin
              feed_q <= F_START;
            end
          end
          F_START: begin
            if (!inv_read_busy) begin
              feed_q <= F_NEXT;
            end
          end
          F_DONE: begin
            if (job_end) begin
              feed_q <= F_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign inv_stream_user = stream_user_q;
  assign inv_hold_release = hold_release;
  assign inv_read_start = (feed_q == F_START) && !inv_read_busy && !clear;
  assign inv_read_user = sch_assign_user;
  assign sch_assign_valid = assign_take;
  assign feed_done = (feed_q == F_DONE);

endmodule
