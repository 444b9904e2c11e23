// Protocol and invariant checks for mrt_sb.
module mrt_sb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sb_tx_clk,
    input logic        sb_tx_data,
    input logic        trn_sb_tx_valid,
    input logic [51:0] trn_sb_tx_msg,
    input logic        sb_trn_tx_ready,
    input logic        sb_trn_rx_valid,
    input logic        csr_sb_tx_valid,
    input logic [51:0] csr_sb_tx_msg,
    input logic        sb_csr_tx_ready,
    input logic        sb_csr_rx_valid,
    input logic        fwd_sb_tx_valid,
    input logic [51:0] fwd_sb_tx_msg,
    input logic        sb_fwd_tx_ready,
    input logic        sb_fwd_rx_valid,
    input logic [51:0] sb_fwd_rx_msg,
    input logic        fwd_sb_rx_ready,
    input logic        sb_err,
    input logic [ 3:0] sb_tx_base,
    input logic [ 3:0] sb_tx_next,
    input logic [ 3:0] sb_tx_send,
    input logic        sb_ctl_load,
    input logic        sb_ctl_owed,
    input logic        sb_data_load,
    input logic        sb_rx_accept,
    input logic [ 3:0] sb_rx_expected,
    input logic        sb_sync_wait,
    input logic        sb_sync_request_owed,
    input logic        sb_sync_reply_owed,
    input logic        sb_sync_load,
    input logic        sb_sync_request_load,
    input logic        sb_rx_is_sync,
    input logic        sb_rx_sync_request,
    input logic        sb_rx_sync_reply,
    input logic [ 3:0] sb_seq_offset,
    input logic [55:0] sb_load_payload
);

  localparam int RETRY_CYCLES = 2048;
  // a repeat can wait behind one reply already on the wire
  localparam int REQUEST_LATE = RETRY_CYCLES + 64 * 4 + 32 + 8;
  localparam logic [3:0] OP_ACK = 4'h0;
  localparam logic [3:0] OP_NAK = 4'h1;
  localparam logic [3:0] OP_SYNC = 4'hA;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // client handshakes: a client holds its message until taken
  a_trn_ready_valid :
  assert property (sb_trn_tx_ready |-> trn_sb_tx_valid);
  a_csr_ready_valid :
  assert property (sb_csr_tx_ready |-> csr_sb_tx_valid);
  a_fwd_ready_valid :
  assert property (sb_fwd_tx_ready |-> fwd_sb_tx_valid);
  a_one_client_taken :
  assert property ($onehot0({sb_trn_tx_ready, sb_csr_tx_ready, sb_fwd_tx_ready}));

  // clients never use the transport's own opcodes
  a_trn_opcode :
  assert property (sb_trn_tx_ready |-> !(trn_sb_tx_msg[3:0] inside {OP_ACK, OP_NAK, OP_SYNC}));
  a_csr_opcode :
  assert property (sb_csr_tx_ready |-> !(csr_sb_tx_msg[3:0] inside {OP_ACK, OP_NAK, OP_SYNC}));
  a_fwd_opcode :
  assert property (sb_fwd_tx_ready |-> !(fwd_sb_tx_msg[3:0] inside {OP_ACK, OP_NAK, OP_SYNC}));

  a_trn_tx_held :
  assert property (trn_sb_tx_valid && !sb_trn_tx_ready |=> trn_sb_tx_valid && $stable(
      trn_sb_tx_msg
  ))
  else $error("mrt_sb: trn client withdrew or changed a message before it was taken");
  a_csr_tx_held :
  assert property (csr_sb_tx_valid && !sb_csr_tx_ready |=> csr_sb_tx_valid && $stable(
      csr_sb_tx_msg
  ))
  else $error("mrt_sb: csr client withdrew or changed a message before it was taken");
  a_fwd_tx_held :
  assert property (fwd_sb_tx_valid && !sb_fwd_tx_ready |=> fwd_sb_tx_valid && $stable(
      fwd_sb_tx_msg
  ))
  else $error("mrt_sb: fwd client withdrew or changed a message before it was taken");

  // delivery
  a_trn_rx_pulse :
  assert property (sb_trn_rx_valid |=> !sb_trn_rx_valid);
  a_csr_rx_pulse :
  assert property (sb_csr_rx_valid |=> !sb_csr_rx_valid);
  a_one_delivery :
  assert property ($onehot0({sb_trn_rx_valid, sb_csr_rx_valid}));
  a_fwd_rx_held :
  assert property (sb_fwd_rx_valid && !fwd_sb_rx_ready |=> sb_fwd_rx_valid && $stable(
      sb_fwd_rx_msg
  ));
  a_err_pulse :
  assert property (sb_err |=> !sb_err);

  // window
  a_window_size :
  assert property (4'(sb_tx_next - sb_tx_base) <= 4'd4);
  a_send_in_window :
  assert property (4'(sb_tx_send - sb_tx_base) <= 4'(sb_tx_next - sb_tx_base));
  a_one_load :
  assert property (!(sb_ctl_load && sb_data_load));
  a_expected_steps :
  assert property (sb_rx_accept |=> sb_rx_expected == 4'($past(sb_rx_expected) + 4'd1));
  a_expected_held :
  assert property (!sb_rx_accept && !sb_rx_is_sync |=> $stable(sb_rx_expected));
  a_expected_cleared :
  assert property (sb_rx_is_sync |=> sb_rx_expected == 4'd0);

  // SB_SYNC: nothing sequenced and no acknowledgment until our reply arrives
  a_wait_takes_nothing :
  assert property (sb_sync_wait |-> !sb_trn_tx_ready && !sb_csr_tx_ready && !sb_fwd_tx_ready);
  a_wait_sends_only_sync :
  assert property (sb_sync_wait |-> !sb_data_load && !sb_ctl_load);
  a_wait_accepts_nothing :
  assert property (sb_sync_wait |-> !sb_rx_accept);
  a_wait_ends_on_reply :
  assert property ($fell(sb_sync_wait) |-> $past(sb_rx_sync_reply));
  a_wait_only_after_reset :
  assert property (!sb_sync_wait |=> !sb_sync_wait);
  a_request_only_waiting :
  assert property (sb_sync_request_owed |-> sb_sync_wait);
  a_window_empty_waiting :
  assert property (sb_sync_wait |-> sb_tx_next == sb_tx_base);

  // a request renumbers from the oldest message, which is sent again after the reply
  a_request_renumbers :
  assert property (sb_rx_sync_request |=> sb_seq_offset == sb_tx_base && sb_tx_send == sb_tx_base &&
                   sb_sync_reply_owed);
  a_offset_held :
  assert property (!sb_rx_sync_request |=> $stable(sb_seq_offset));
  a_sync_not_acknowledged :
  assert property (sb_rx_is_sync |=> !sb_ctl_owed);
  a_reply_first :
  assert property (sb_sync_reply_owed |-> !sb_data_load && !sb_ctl_load);
  a_sync_message :
  assert property (sb_sync_load |-> sb_load_payload[3:0] == OP_SYNC && sb_load_payload[7:4] == 4'd0 &&
                   sb_load_payload[55:9] == '0 && sb_load_payload[8] == !sb_sync_request_load);

  // request repeat interval
  int   chk_since_request;
  logic chk_request_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_request <= 0;
      chk_request_seen  <= 1'b0;
    end else if (sb_sync_request_load) begin
      chk_since_request <= 0;
      chk_request_seen  <= 1'b1;
    end else if (chk_since_request < REQUEST_LATE + 1) begin
      chk_since_request <= chk_since_request + 1;
    end
  end

  a_request_spacing :
  assert property (sb_sync_request_load && chk_request_seen |-> chk_since_request >= RETRY_CYCLES - 1)
  else $error("mrt_sb: SB_SYNC request repeated early");
  a_request_repeats :
  assert property (sb_sync_wait |-> chk_since_request <= REQUEST_LATE)
  else $error("mrt_sb: no SB_SYNC request while waiting for the reply");

  // wires: data moves only while the clock is low, high phases last two cycles
  a_data_with_clock_low :
  assert property ($changed(sb_tx_data) |-> !sb_tx_clk);
  a_high_two_cycles :
  assert property ($rose(sb_tx_clk) |=> sb_tx_clk ##1 !sb_tx_clk);

  // cover points
  cp_err_sb_crc :
  cover property (@(posedge clk) disable iff (!rst_n) sb_err);

endmodule

bind mrt_sb mrt_sb_chk u_mrt_sb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sb_tx_clk           (sb_tx_clk),
    .sb_tx_data          (sb_tx_data),
    .trn_sb_tx_valid     (trn_sb_tx_valid),
    .trn_sb_tx_msg       (trn_sb_tx_msg),
    .sb_trn_tx_ready     (sb_trn_tx_ready),
    .sb_trn_rx_valid     (sb_trn_rx_valid),
    .csr_sb_tx_valid     (csr_sb_tx_valid),
    .csr_sb_tx_msg       (csr_sb_tx_msg),
    .sb_csr_tx_ready     (sb_csr_tx_ready),
    .sb_csr_rx_valid     (sb_csr_rx_valid),
    .fwd_sb_tx_valid     (fwd_sb_tx_valid),
    .fwd_sb_tx_msg       (fwd_sb_tx_msg),
    .sb_fwd_tx_ready     (sb_fwd_tx_ready),
    .sb_fwd_rx_valid     (sb_fwd_rx_valid),
    .sb_fwd_rx_msg       (sb_fwd_rx_msg),
    .fwd_sb_rx_ready     (fwd_sb_rx_ready),
    .sb_err              (sb_err),
    .sb_tx_base          (sb_tx_base),
    .sb_tx_next          (sb_tx_next),
    .sb_tx_send          (sb_tx_send),
    .sb_ctl_load         (sb_ctl_load),
    .sb_ctl_owed         (sb_ctl_owed),
    .sb_data_load        (sb_data_load),
    .sb_rx_accept        (sb_rx_accept),
    .sb_rx_expected      (sb_rx_expected),
    .sb_sync_wait        (sb_sync_wait),
    .sb_sync_request_owed(sb_sync_request_owed),
    .sb_sync_reply_owed  (sb_sync_reply_owed),
    .sb_sync_load        (sb_sync_load),
    .sb_sync_request_load(sb_sync_request_load),
    .sb_rx_is_sync       (sb_rx_is_sync),
    .sb_rx_sync_request  (sb_rx_sync_request),
    .sb_rx_sync_reply    (sb_rx_sync_reply),
    .sb_seq_offset       (sb_seq_offset),
    .sb_load_payload     (sb_load_payload)
);
