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
    input logic [1:0] lpc_msg_valid_q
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
    .lpc_msg_valid_q(lpc_msg_valid_q)
);
