// Request queue checks for mrt_csr_sbq. Sideband messages start at least 286
// of the sender's cycles apart, and a request must never find the queue full.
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

  localparam int DEPTH = 4;

  // 64 bits of 4 cycles and 32 cycles of clock low between messages, which
  // take in the 2 low cycles that open bit 0
  localparam int MSG_CYCLES = 64 * 4 - 2 + 32;

  // A neighbor clock up to 300 ppm fast, the largest offset tested, brings
  // messages closer by up to 286 x 300e-6 = 0.09 of our cycles, so we allow
  // that fraction rounded up to a whole cycle.
  localparam int PPM_MAX = 300;
  localparam int RX_GAP_MIN = MSG_CYCLES - (MSG_CYCLES * PPM_MAX + 999_999) / 1_000_000;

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
  assert property (@(posedge clk) disable iff (!rst_n) sbq_rx_valid |-> rx_gap >= RX_GAP_MIN)
  else
    $error("mrt_csr_sbq: sideband messages %0d cycles apart, closer than %0d", rx_gap, RX_GAP_MIN);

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
