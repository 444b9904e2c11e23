// Low-power coordination of the two ports. The first LP_REQ is held while
// NOPs keep flowing, and both neighbors are granted together once both have
// asked and the buffers, replay rings, NAK state and training of both hops are
// quiet. After both confirmations the same check runs again before the ports
// are put to sleep, and a wake from either side or from CTRL.WAKE retrains both.
module mrt_lpc (
    clk,
    rst_n,
    cfg_lp_en,
    cfg_lp_timeout,
    cfg_wake,
    a_lp_rx_valid,
    a_lp_rx_kind,
    a_lp_tx_valid,
    a_lp_tx_kind,
    a_lp_tx_ready,
    a_commit,
    a_port_idle,
    a_hop_clear,
    a_state,
    b_lp_rx_valid,
    b_lp_rx_kind,
    b_lp_tx_valid,
    b_lp_tx_kind,
    b_lp_tx_ready,
    b_commit,
    b_port_idle,
    b_hop_clear,
    b_state,
    sfb_ab_empty,
    sfb_ba_empty,
    lpc_sleep,
    lpc_wake,
    lpc_status
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  `include "mrt_sb_defs.vh"
  `include "mrt_lp_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = MRT_LPC_PORTS;

  input wire clk;
  input wire rst_n;

  // registers
  input wire cfg_lp_en;
  input wire [MRT_LP_TIMEOUT_W-1:0] cfg_lp_timeout;
  input wire cfg_wake;

  // port A
  input wire a_lp_rx_valid;
  input wire [MRT_SB_KIND_W-1:0] a_lp_rx_kind;
  output wire a_lp_tx_valid;
  output wire [MRT_SB_KIND_W-1:0] a_lp_tx_kind;
  input wire a_lp_tx_ready;
  input wire a_commit;
  input wire a_port_idle;
  input wire a_hop_clear;
  input wire [MRT_LSTATE_W-1:0] a_state;

  // port B
  input wire b_lp_rx_valid;
  input wire [MRT_SB_KIND_W-1:0] b_lp_rx_kind;
  output wire b_lp_tx_valid;
  output wire [MRT_SB_KIND_W-1:0] b_lp_tx_kind;
  input wire b_lp_tx_ready;
  input wire b_commit;
  input wire b_port_idle;
  input wire b_hop_clear;
  input wire [MRT_LSTATE_W-1:0] b_state;

  // buffers
  input wire sfb_ab_empty;
  input wire sfb_ba_empty;

  // both trn units and LP_STATUS
  output reg lpc_sleep;
  output reg lpc_wake;
  output wire [MRT_LP_STATUS_W-1:0] lpc_status;

  // per-port views, index 0 for A and 1 for B
  wire [        PORTS-1:0] lpc_rx_valid;
  wire [MRT_SB_KIND_W-1:0] lpc_rx_kind    [0:PORTS-1];
  wire [        PORTS-1:0] lpc_tx_ready;
  wire [        PORTS-1:0] lpc_rx_req;
  wire [        PORTS-1:0] lpc_rx_answer;
  wire [        PORTS-1:0] lpc_rx_confirm;
  wire [        PORTS-1:0] lpc_rx_wake;

  assign lpc_rx_valid = {b_lp_rx_valid, a_lp_rx_valid};
  assign lpc_rx_kind[MRT_LPC_A] = a_lp_rx_kind;
  assign lpc_rx_kind[MRT_LPC_B] = b_lp_rx_kind;
  assign lpc_tx_ready = {b_lp_tx_ready, a_lp_tx_ready};

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_rx
      assign lpc_rx_req[port] = lpc_rx_valid[port] && (lpc_rx_kind[port] == MRT_LP_REQ);
      assign lpc_rx_confirm[port] = lpc_rx_valid[port] && (lpc_rx_kind[port] == MRT_LP_CONFIRM);
      assign lpc_rx_answer[port] = lpc_rx_confirm[port] ||
          (lpc_rx_valid[port] && (lpc_rx_kind[port] == MRT_LP_ABORT));
      assign lpc_rx_wake[port] = lpc_rx_valid[port] && (lpc_rx_kind[port] == MRT_LP_WAKE);
    end
  endgenerate

  // Register the quiet check once, because its inputs come from both ports
  // and both buffers. A request or an answer always follows the last commit
  // by a sideband round trip, so the cycle of lag is harmless.
  reg             lpc_quiet_s1;
  reg [PORTS-1:0] lpc_commit_s1;
  reg [PORTS-1:0] lpc_clear_s1;
  reg [PORTS-1:0] lpc_in_low_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpc_quiet_s1  <= 1'b0;
      lpc_commit_s1 <= {PORTS{1'b0}};
      lpc_clear_s1  <= {PORTS{1'b0}};
      lpc_in_low_s1 <= {PORTS{1'b0}};
    end else begin
      lpc_quiet_s1 <= sfb_ab_empty && sfb_ba_empty && a_port_idle && b_port_idle &&
          (a_state == MRT_LS_ACTIVE) && (b_state == MRT_LS_ACTIVE);
      lpc_commit_s1 <= {b_commit, a_commit};
      lpc_clear_s1 <= {b_hop_clear, a_hop_clear};
      lpc_in_low_s1 <= {(b_state == MRT_LS_LOW_POWER), (a_state == MRT_LS_LOW_POWER)};
    end
  end

  // pending timeout
  reg  [MRT_LPC_STATE_W-1:0] lpc_state_q;
  reg  [          PORTS-1:0] lpc_pend_q;
  reg  [MRT_LPC_TIMER_W-1:0] lpc_timer_q;
  reg  [MRT_LPC_TIMER_W-1:0] lpc_limit_q;
  wire                       lpc_expired;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpc_limit_q <= {MRT_LPC_TIMER_W{1'b0}};
    end else begin
      lpc_limit_q <= {cfg_lp_timeout, {MRT_LPC_TICK_W{1'b0}}};
    end
  end

  assign lpc_expired = (lpc_timer_q >= lpc_limit_q);

  // request, answer and wake decisions
  reg  [           PORTS-1:0] lpc_answered_q;
  reg  [           PORTS-1:0] lpc_confirmed_q;
  reg  [MRT_LPC_SETTLE_W-1:0] lpc_settle_q;
  reg  [ MRT_LPC_STATE_W-1:0] lpc_state_d;
  reg  [           PORTS-1:0] lpc_pend_d;
  reg  [           PORTS-1:0] lpc_answered_d;
  reg  [           PORTS-1:0] lpc_confirmed_d;
  reg  [           PORTS-1:0] lpc_send;
  reg  [   MRT_SB_KIND_W-1:0] lpc_send_kind;
  reg                         lpc_sleep_d;
  reg                         lpc_wake_d;
  reg  [           PORTS-1:0] lpc_declined;
  reg  [           PORTS-1:0] lpc_waiting;
  wire                        lpc_settled;

  assign lpc_settled = (lpc_settle_q == {MRT_LPC_SETTLE_W{1'b1}});

  always @(*) begin
    lpc_state_d     = lpc_state_q;
    lpc_pend_d      = lpc_pend_q;
    lpc_answered_d  = lpc_answered_q;
    lpc_confirmed_d = lpc_confirmed_q;
    lpc_send        = {PORTS{1'b0}};
    lpc_send_kind   = MRT_LP_DECLINE;
    lpc_sleep_d     = 1'b0;
    lpc_wake_d      = 1'b0;
    lpc_declined    = {PORTS{1'b0}};
    lpc_waiting     = {PORTS{1'b0}};

    case (lpc_state_q)
      MRT_LPC_GRANTED: begin
        // a hop whose state was cleared will never answer, so it counts as an abort
        lpc_answered_d  = lpc_answered_q | lpc_rx_answer | lpc_clear_s1;
        lpc_confirmed_d = lpc_confirmed_q | (lpc_rx_confirm & ~lpc_answered_q & ~lpc_clear_s1);
        if (lpc_answered_q == {PORTS{1'b1}}) begin
          lpc_send        = {PORTS{1'b1}};
          lpc_answered_d  = {PORTS{1'b0}};
          lpc_confirmed_d = {PORTS{1'b0}};
          if ((lpc_confirmed_q == {PORTS{1'b1}}) && lpc_quiet_s1 && cfg_lp_en) begin
            lpc_send_kind = MRT_LP_ENTER;
            lpc_sleep_d   = 1'b1;
            lpc_state_d   = MRT_LPC_LOW;
          end else begin
            lpc_send_kind = MRT_LP_CANCEL;
            lpc_state_d   = MRT_LPC_OPEN;
          end
        end
      end

      MRT_LPC_LOW: begin
        if (cfg_wake || (|lpc_rx_wake) || (lpc_settled && (lpc_in_low_s1 != {PORTS{1'b1}}))) begin
          lpc_wake_d  = 1'b1;
          lpc_state_d = MRT_LPC_OPEN;
        end
      end

      default: begin
        // a request waiting alone is declined on payload from its neighbor or
        // on the timeout, before a request in the same cycle is looked at
        lpc_declined = lpc_pend_q & (lpc_commit_s1 | {PORTS{lpc_expired || !cfg_lp_en}});
        lpc_waiting  = (lpc_pend_q & ~lpc_declined) | lpc_rx_req;
        if (!cfg_lp_en) begin
          lpc_send   = lpc_pend_q | lpc_rx_req;
          lpc_pend_d = {PORTS{1'b0}};
        end else if (lpc_waiting == {PORTS{1'b1}}) begin
          lpc_send   = {PORTS{1'b1}};
          lpc_pend_d = {PORTS{1'b0}};
          if (lpc_quiet_s1) begin
            lpc_send_kind = MRT_LP_GRANT;
            lpc_state_d   = MRT_LPC_GRANTED;
          end
        end else begin
          lpc_send   = lpc_declined;
          lpc_pend_d = lpc_waiting;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpc_state_q     <= MRT_LPC_OPEN;
      lpc_pend_q      <= {PORTS{1'b0}};
      lpc_answered_q  <= {PORTS{1'b0}};
      lpc_confirmed_q <= {PORTS{1'b0}};
      lpc_sleep       <= 1'b0;
      lpc_wake        <= 1'b0;
    end else begin
      lpc_state_q     <= lpc_state_d;
      lpc_pend_q      <= lpc_pend_d;
      lpc_answered_q  <= lpc_answered_d;
      lpc_confirmed_q <= lpc_confirmed_d;
      lpc_sleep       <= lpc_sleep_d;
      lpc_wake        <= lpc_wake_d;
    end
  end

  // the timer runs while exactly one request waits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpc_timer_q <= {MRT_LPC_TIMER_W{1'b0}};
    end else if ((lpc_pend_d != lpc_pend_q) || (lpc_pend_q == {PORTS{1'b0}})) begin
      lpc_timer_q <= {MRT_LPC_TIMER_W{1'b0}};
    end else if (!lpc_expired) begin
      lpc_timer_q <= lpc_timer_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpc_settle_q <= {MRT_LPC_SETTLE_W{1'b0}};
    end else if (lpc_state_q != MRT_LPC_LOW) begin
      lpc_settle_q <= {MRT_LPC_SETTLE_W{1'b0}};
    end else if (!lpc_settled) begin
      lpc_settle_q <= lpc_settle_q + 1'b1;
    end
  end

  // Messages to the neighbors. A wake can come while LP_ENTER still waits for
  // its port, so LP_WAKE is owed in a flag of its own, and it goes out behind
  // a message that was waiting at the wake and ahead of any later one.
  reg  [        PORTS-1:0] lpc_msg_valid_q;
  reg  [MRT_SB_KIND_W-1:0] lpc_msg_kind_q    [0:PORTS-1];
  reg  [        PORTS-1:0] lpc_wake_owed_q;
  reg  [        PORTS-1:0] lpc_wake_behind_q;
  wire [        PORTS-1:0] lpc_show_msg;

  assign lpc_show_msg = lpc_msg_valid_q & (~lpc_wake_owed_q | lpc_wake_behind_q);

  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lpc_msg_valid_q   <= {PORTS{1'b0}};
      lpc_wake_owed_q   <= {PORTS{1'b0}};
      lpc_wake_behind_q <= {PORTS{1'b0}};
      for (index = 0; index < PORTS; index = index + 1) begin
        lpc_msg_kind_q[index] <= MRT_LP_DECLINE;
      end
    end else begin
      for (index = 0; index < PORTS; index = index + 1) begin
        if (lpc_send[index]) begin
          lpc_msg_valid_q[index] <= 1'b1;
          lpc_msg_kind_q[index]  <= lpc_send_kind;
        end else if (lpc_tx_ready[index] && lpc_show_msg[index]) begin
          lpc_msg_valid_q[index] <= 1'b0;
        end

        if (lpc_wake_d) begin
          lpc_wake_owed_q[index] <= 1'b1;
          lpc_wake_behind_q[index] <= lpc_msg_valid_q[index] &&
              !(lpc_tx_ready[index] && lpc_show_msg[index]);
        end else if (lpc_tx_ready[index] && !lpc_show_msg[index]) begin
          lpc_wake_owed_q[index] <= 1'b0;
        end
      end
    end
  end

  assign a_lp_tx_valid = lpc_msg_valid_q[MRT_LPC_A] || lpc_wake_owed_q[MRT_LPC_A];
  assign a_lp_tx_kind = lpc_show_msg[MRT_LPC_A] ? lpc_msg_kind_q[MRT_LPC_A] : MRT_LP_WAKE;
  assign b_lp_tx_valid = lpc_msg_valid_q[MRT_LPC_B] || lpc_wake_owed_q[MRT_LPC_B];
  assign b_lp_tx_kind = lpc_show_msg[MRT_LPC_B] ? lpc_msg_kind_q[MRT_LPC_B] : MRT_LP_WAKE;

  // LP_STATUS
  assign lpc_status = {lpc_pend_q[MRT_LPC_B], lpc_pend_q[MRT_LPC_A], (lpc_state_q == MRT_LPC_LOW)};

endmodule
