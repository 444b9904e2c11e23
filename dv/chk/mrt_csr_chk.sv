// Protocol and invariant checks for mrt_csr.
module mrt_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        csr_apb_exec,
    input logic        csr_a_grant,
    input logic        csr_b_grant,
    input logic        csr_a_req_valid,
    input logic        csr_b_req_valid,
    input logic [13:0] csr_irq_status_q,
    input logic [13:0] csr_irq_enable_q,
    input logic        csr_irq_pin_dest,
    input logic        sb_csr_a_rx_valid,
    input logic [ 3:0] sb_csr_a_rx_op,
    input logic        csr_sb_a_tx_valid,
    input logic [51:0] csr_sb_a_tx_msg,
    input logic        sb_csr_a_tx_ready,
    input logic        sb_csr_b_rx_valid,
    input logic [ 3:0] sb_csr_b_rx_op,
    input logic        csr_sb_b_tx_valid,
    input logic [51:0] csr_sb_b_tx_msg,
    input logic        sb_csr_b_tx_ready
);

  localparam logic [3:0] OP_REG_RD = 4'h2;
  localparam logic [3:0] OP_REG_WR = 4'h3;
  localparam logic [3:0] OP_REG_CPL = 4'h4;
  localparam logic [3:0] OP_ERR_RPT = 4'h8;
  localparam logic [3:0] OP_IRQ = 4'h9;

  // outputs held low in reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == 32'd0 && !irq)
  else $error("mrt_csr: APB or irq output not low in reset");

  // requester side of APB
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable));

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable && !pready) |=>
      (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));

  // completer side of APB: zero wait states
  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !pready) |=> pready)
  else $error("mrt_csr: access not answered in the next cycle");

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> prdata == 32'd0);

  // register access arbitration
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {csr_apb_exec, csr_a_grant, csr_b_grant}
  ));

  a_apb_first :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_a_grant || csr_b_grant) |-> !csr_apb_exec);

  a_a_before_b :
  assert property (@(posedge clk) disable iff (!rst_n) csr_b_grant |-> !csr_a_req_valid);

  a_no_idle_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (!csr_apb_exec && (csr_a_req_valid || csr_b_req_valid))
      |-> (csr_a_grant || csr_b_grant));

  // irq level
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == ((|(csr_irq_status_q & csr_irq_enable_q)) && csr_irq_pin_dest));

  // sideband message ports
  a_a_rx_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) sb_csr_a_rx_valid |->
      (sb_csr_a_rx_op == OP_REG_RD || sb_csr_a_rx_op == OP_REG_WR));

  a_b_rx_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) sb_csr_b_rx_valid |->
      (sb_csr_b_rx_op == OP_REG_RD || sb_csr_b_rx_op == OP_REG_WR));

  a_a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_sb_a_tx_valid && !sb_csr_a_tx_ready) |=>
      (csr_sb_a_tx_valid && $stable(
      csr_sb_a_tx_msg
  )));

  a_b_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_sb_b_tx_valid && !sb_csr_b_tx_ready) |=>
      (csr_sb_b_tx_valid && $stable(
      csr_sb_b_tx_msg
  )));

  a_a_tx_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sb_a_tx_valid |->
      (csr_sb_a_tx_msg[3:0] == OP_REG_CPL || csr_sb_a_tx_msg[3:0] == OP_ERR_RPT ||
       csr_sb_a_tx_msg[3:0] == OP_IRQ));

  a_b_tx_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sb_b_tx_valid |->
      (csr_sb_b_tx_msg[3:0] == OP_REG_CPL || csr_sb_b_tx_msg[3:0] == OP_ERR_RPT ||
       csr_sb_b_tx_msg[3:0] == OP_IRQ));

endmodule

bind mrt_csr mrt_csr_chk u_mrt_csr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .csr_apb_exec     (csr_apb_exec),
    .csr_a_grant      (csr_a_grant),
    .csr_b_grant      (csr_b_grant),
    .csr_a_req_valid  (csr_a_req_valid),
    .csr_b_req_valid  (csr_b_req_valid),
    .csr_irq_status_q (csr_irq_status_q),
    .csr_irq_enable_q (csr_irq_enable_q),
    .csr_irq_pin_dest (csr_irq_dest_q[0]),
    .sb_csr_a_rx_valid(sb_csr_a_rx_valid),
    .sb_csr_a_rx_op   (sb_csr_a_rx_msg[3:0]),
    .csr_sb_a_tx_valid(csr_sb_a_tx_valid),
    .csr_sb_a_tx_msg  (csr_sb_a_tx_msg),
    .sb_csr_a_tx_ready(sb_csr_a_tx_ready),
    .sb_csr_b_rx_valid(sb_csr_b_rx_valid),
    .sb_csr_b_rx_op   (sb_csr_b_rx_msg[3:0]),
    .csr_sb_b_tx_valid(csr_sb_b_tx_valid),
    .csr_sb_b_tx_msg  (csr_sb_b_tx_msg),
    .sb_csr_b_tx_ready(sb_csr_b_tx_ready)
);
