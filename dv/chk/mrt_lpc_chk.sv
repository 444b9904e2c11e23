// Low-power coordination checks for mrt_lpc.
module mrt_lpc_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_lp_en,
    input logic       a_lp_tx_valid,
    input logic [3:0] a_lp_tx_kind,
    input logic       a_lp_tx_ready,
    input logic       b_lp_tx_valid,
    input logic [3:0] b_lp_tx_kind,
    input logic       b_lp_tx_ready,
    input logic       a_port_idle,
    input logic       b_port_idle,
    input logic [3:0] a_state,
    input logic [3:0] b_state,
    input logic       sfb_ab_empty,
    input logic       sfb_ba_empty,
    input logic       lpc_sleep,
    input logic       lpc_wake,
    input logic [2:0] lpc_status,
    input logic [1:0] lpc_state_q,
    input logic [1:0] lpc_pend_q,
    input logic [1:0] lpc_send,
    input logic [3:0] lpc_send_kind,
    input logic [1:0] lpc_msg_valid_q,
    input logic       cfg_wake,
    input logic       a_lp_rx_valid,
    input logic [3:0] a_lp_rx_kind,
    input logic       b_lp_rx_valid,
    input logic [3:0] b_lp_rx_kind,
    input logic       a_commit,
    input logic       b_commit
);

  localparam logic [3:0] LP_GRANT = 4'd1;
  localparam logic [3:0] LP_ENTER = 4'd5;
  localparam logic [3:0] LS_ACTIVE = 4'd5;
  localparam logic [1:0] LPC_OPEN = 2'd0;
  localparam logic [1:0] LPC_LOW = 2'd2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic quiet;
  assign quiet = sfb_ab_empty && sfb_ba_empty && a_port_idle && b_port_idle &&
      (a_state == LS_ACTIVE) && (b_state == LS_ACTIVE);

  // grant and entry only on a quiet retimer, to both neighbors at once
  a_grant_quiet :
  assert property (|lpc_send && lpc_send_kind == LP_GRANT |-> $past(quiet) && cfg_lp_en);
  a_grant_both :
  assert property (|lpc_send && lpc_send_kind == LP_GRANT |-> lpc_send == 2'b11);
  a_enter_quiet :
  assert property (|lpc_send && lpc_send_kind == LP_ENTER |-> $past(quiet) && cfg_lp_en);
  a_enter_sleeps :
  assert property (|lpc_send && lpc_send_kind == LP_ENTER |=> lpc_sleep);

  // the lanes never go idle while either buffer or replay ring holds a flit
  a_sleep_empty :
  assert property (lpc_sleep |-> sfb_ab_empty && sfb_ba_empty && a_port_idle && b_port_idle);
  a_sleep_not_wake :
  assert property (!(lpc_sleep && lpc_wake));
  a_sleep_pulse :
  assert property (lpc_sleep |=> !lpc_sleep);
  a_wake_pulse :
  assert property (lpc_wake |=> !lpc_wake);

  // requests wait only while no grant is out, and LP_STATUS follows the state
  a_pending_open :
  assert property (lpc_pend_q != 2'b00 |-> lpc_state_q == LPC_OPEN);
  a_pending_lone :
  assert property (lpc_pend_q != 2'b11);
  a_status :
  assert property (lpc_status == {lpc_pend_q, lpc_state_q == LPC_LOW});

  // a message is never replaced before its port took it
  a_msg_a_kept :
  assert property (lpc_send[0] |-> !lpc_msg_valid_q[0] || a_lp_tx_ready);
  a_msg_b_kept :
  assert property (lpc_send[1] |-> !lpc_msg_valid_q[1] || b_lp_tx_ready);
  a_tx_a_held :
  assert property (a_lp_tx_valid && !a_lp_tx_ready |=> a_lp_tx_valid && $stable(a_lp_tx_kind));
  a_tx_b_held :
  assert property (b_lp_tx_valid && !b_lp_tx_ready |=> b_lp_tx_valid && $stable(b_lp_tx_kind));

  // cover points
  localparam logic [3:0] LP_DECLINE = 4'd2;
  localparam logic [3:0] LP_ABORT = 4'd4;
  localparam logic [3:0] LP_CANCEL = 4'd6;
  localparam logic [3:0] LP_WAKE = 4'd7;
  localparam logic [3:0] LS_LOW_POWER = 4'd7;
  localparam int RECENT = 8;

  logic decline_lone;
  logic decline_both;
  logic decline_a;

  assign decline_lone = $onehot(lpc_send) && lpc_send_kind == LP_DECLINE;
  assign decline_both = lpc_send == 2'b11 && lpc_send_kind == LP_DECLINE;
  assign decline_a = lpc_send[0];

  // commits from each neighbor in the last few cycles, for the payload decline
  logic [3:0] a_commit_age;
  logic [3:0] b_commit_age;
  logic       waiting_committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_commit_age <= '1;
      b_commit_age <= '1;
    end else begin
      a_commit_age <= a_commit ? '0 : (a_commit_age == '1 ? a_commit_age : a_commit_age + 4'd1);
      b_commit_age <= b_commit ? '0 : (b_commit_age == '1 ? b_commit_age : b_commit_age + 4'd1);
    end
  end

  assign waiting_committed = decline_a ? (a_commit || a_commit_age < 4'(RECENT)) :
      (b_commit || b_commit_age < 4'(RECENT));

  cp_lp_enter :
  cover property (|lpc_send && lpc_send_kind == LP_ENTER);

  cp_lp_decline_timeout :
  cover property (decline_lone && cfg_lp_en && !waiting_committed);

  cp_lp_decline_payload :
  cover property (decline_lone && cfg_lp_en && waiting_committed);

  cp_lp_decline_disabled :
  cover property (decline_lone && !cfg_lp_en);

  cp_lp_decline_check :
  cover property (decline_both);

  // an LP_ABORT since the last grant
  logic abort_seen;

  cp_lp_cancel_abort :
  cover property (|lpc_send && lpc_send_kind == LP_CANCEL && abort_seen);

  cp_lp_cancel_check :
  cover property (|lpc_send && lpc_send_kind == LP_CANCEL && !abort_seen);

  // The wake cause is latched at its first event in low power, because the
  // wake pulse may follow it by a few cycles.
  localparam logic [2:0] WAKE_NONE = 3'd0;
  localparam logic [2:0] WAKE_MSG_A = 3'd1;
  localparam logic [2:0] WAKE_MSG_B = 3'd2;
  localparam logic [2:0] WAKE_REG = 3'd3;
  localparam logic [2:0] WAKE_HOP = 3'd4;

  logic [2:0] wake_cause_q;
  logic [2:0] wake_cause_now;
  logic [2:0] wake_cause;
  logic [3:0] a_state_q;
  logic [3:0] b_state_q;

  always_comb begin
    wake_cause_now = WAKE_NONE;
    if (lpc_state_q == LPC_LOW) begin
      if (a_lp_rx_valid && a_lp_rx_kind == LP_WAKE) wake_cause_now = WAKE_MSG_A;
      else if (b_lp_rx_valid && b_lp_rx_kind == LP_WAKE) wake_cause_now = WAKE_MSG_B;
      else if (cfg_wake) wake_cause_now = WAKE_REG;
      else if ((a_state_q == LS_LOW_POWER && a_state != LS_LOW_POWER) ||
               (b_state_q == LS_LOW_POWER && b_state != LS_LOW_POWER))
        wake_cause_now = WAKE_HOP;
    end
    wake_cause = (wake_cause_q != WAKE_NONE) ? wake_cause_q : wake_cause_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_cause_q <= WAKE_NONE;
      abort_seen   <= 1'b0;
      a_state_q    <= '0;
      b_state_q    <= '0;
    end else begin
      a_state_q <= a_state;
      b_state_q <= b_state;
      if (lpc_wake || lpc_state_q != LPC_LOW) wake_cause_q <= WAKE_NONE;
      else wake_cause_q <= wake_cause;
      if (|lpc_send && lpc_send_kind == LP_GRANT) abort_seen <= 1'b0;
      else if ((a_lp_rx_valid && a_lp_rx_kind == LP_ABORT) || (b_lp_rx_valid && b_lp_rx_kind == LP_ABORT))
        abort_seen <= 1'b1;
    end
  end

  cp_lp_wake_msg_a :
  cover property (lpc_wake && wake_cause == WAKE_MSG_A);

  cp_lp_wake_msg_b :
  cover property (lpc_wake && wake_cause == WAKE_MSG_B);

  cp_lp_wake_reg :
  cover property (lpc_wake && wake_cause == WAKE_REG);

  cp_lp_wake_hop :
  cover property (lpc_wake && wake_cause == WAKE_HOP);

endmodule

bind mrt_lpc mrt_lpc_chk u_mrt_lpc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_lp_en      (cfg_lp_en),
    .a_lp_tx_valid  (a_lp_tx_valid),
    .a_lp_tx_kind   (a_lp_tx_kind),
    .a_lp_tx_ready  (a_lp_tx_ready),
    .b_lp_tx_valid  (b_lp_tx_valid),
    .b_lp_tx_kind   (b_lp_tx_kind),
    .b_lp_tx_ready  (b_lp_tx_ready),
    .a_port_idle    (a_port_idle),
    .b_port_idle    (b_port_idle),
    .a_state        (a_state),
    .b_state        (b_state),
    .sfb_ab_empty   (sfb_ab_empty),
    .sfb_ba_empty   (sfb_ba_empty),
    .lpc_sleep      (lpc_sleep),
    .lpc_wake       (lpc_wake),
    .lpc_status     (lpc_status),
    .lpc_state_q    (lpc_state_q),
    .lpc_pend_q     (lpc_pend_q),
    .lpc_send       (lpc_send),
    .lpc_send_kind  (lpc_send_kind),
    .lpc_msg_valid_q(lpc_msg_valid_q),
    .cfg_wake       (cfg_wake),
    .a_lp_rx_valid  (a_lp_rx_valid),
    .a_lp_rx_kind   (a_lp_rx_kind),
    .b_lp_rx_valid  (b_lp_rx_valid),
    .b_lp_rx_kind   (b_lp_rx_kind),
    .a_commit       (a_commit),
    .b_commit       (b_commit)
);
