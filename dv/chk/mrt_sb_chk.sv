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
    input logic        sb_data_load,
    input logic        sb_rx_accept,
    input logic [ 3:0] sb_rx_expected
);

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
  assert property (!sb_rx_accept |=> $stable(sb_rx_expected));

  // wires: data moves only while the clock is low, high phases last two cycles
  a_data_with_clock_low :
  assert property ($changed(sb_tx_data) |-> !sb_tx_clk);
  a_high_two_cycles :
  assert property ($rose(sb_tx_clk) |=> sb_tx_clk ##1 !sb_tx_clk);

endmodule

bind mrt_sb mrt_sb_chk u_mrt_sb_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sb_tx_clk      (sb_tx_clk),
    .sb_tx_data     (sb_tx_data),
    .trn_sb_tx_valid(trn_sb_tx_valid),
    .trn_sb_tx_msg  (trn_sb_tx_msg),
    .sb_trn_tx_ready(sb_trn_tx_ready),
    .sb_trn_rx_valid(sb_trn_rx_valid),
    .csr_sb_tx_valid(csr_sb_tx_valid),
    .csr_sb_tx_msg  (csr_sb_tx_msg),
    .sb_csr_tx_ready(sb_csr_tx_ready),
    .sb_csr_rx_valid(sb_csr_rx_valid),
    .fwd_sb_tx_valid(fwd_sb_tx_valid),
    .fwd_sb_tx_msg  (fwd_sb_tx_msg),
    .sb_fwd_tx_ready(sb_fwd_tx_ready),
    .sb_fwd_rx_valid(sb_fwd_rx_valid),
    .sb_fwd_rx_msg  (sb_fwd_rx_msg),
    .fwd_sb_rx_ready(fwd_sb_rx_ready),
    .sb_err         (sb_err),
    .sb_tx_base     (sb_tx_base),
    .sb_tx_next     (sb_tx_next),
    .sb_tx_send     (sb_tx_send),
    .sb_ctl_load    (sb_ctl_load),
    .sb_data_load   (sb_data_load),
    .sb_rx_accept   (sb_rx_accept),
    .sb_rx_expected (sb_rx_expected)
);
