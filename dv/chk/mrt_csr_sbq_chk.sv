// Request queue checks for mrt_csr_sbq. A sideband message takes at least
// 288 cycles, and a request must never find the queue full.
module mrt_csr_sbq_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sbq_rx_valid,
    input logic       sbq_push,
    input logic       sbq_full,
    input logic       sbq_req_valid,
    input logic       sbq_req_grant,
    input logic [2:0] sbq_wr_ptr_q,
    input logic [2:0] sbq_ex_ptr_q,
    input logic [2:0] sbq_rd_ptr_q
);

  localparam int MSG_CYCLES = 288;
  localparam int DEPTH = 4;

  int rx_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_gap <= MSG_CYCLES;
    end else if (sbq_rx_valid) begin
      rx_gap <= 1;
    end else if (rx_gap < MSG_CYCLES) begin
      rx_gap <= rx_gap + 1;
    end
  end

  a_rx_rate :
  assert property (@(posedge clk) disable iff (!rst_n) sbq_rx_valid |-> rx_gap >= MSG_CYCLES)
  else $error("mrt_csr_sbq: sideband messages closer than %0d cycles", MSG_CYCLES);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sbq_rx_valid |-> !sbq_full)
  else $error("mrt_csr_sbq: register request arrived with the queue full");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sbq_req_grant |-> sbq_req_valid);

  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (3'(sbq_wr_ptr_q - sbq_ex_ptr_q) <= 3'(sbq_wr_ptr_q - sbq_rd_ptr_q)) &&
      (3'(sbq_wr_ptr_q - sbq_rd_ptr_q) <= 3'(DEPTH)));

  a_full_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) sbq_full |-> !sbq_push);

endmodule

bind mrt_csr_sbq mrt_csr_sbq_chk u_mrt_csr_sbq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sbq_rx_valid (sbq_rx_valid),
    .sbq_push     (sbq_push),
    .sbq_full     (sbq_full),
    .sbq_req_valid(sbq_req_valid),
    .sbq_req_grant(sbq_req_grant),
    .sbq_wr_ptr_q (sbq_wr_ptr_q),
    .sbq_ex_ptr_q (sbq_ex_ptr_q),
    .sbq_rd_ptr_q (sbq_rd_ptr_q)
);
