// Handshake, beat order and scrambler checks for mrt_ftx.
module mrt_ftx_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ftx_data_state,
    input logic         ftx_width8_q,
    input logic         ftx_beat_ready,
    input logic [  1:0] trn_tx_mode,
    input logic [  1:0] txs_beat_kind,
    input logic [  1:0] txs_beat_idx,
    input logic [367:0] ftx_lfsr_q,
    input logic [ 17:0] ftx_tx_idle,
    input logic [575:0] ftx_tx_data
);

  localparam int LANES = 16;
  localparam int LFSR_W = 23;
  localparam int PHYS = 18;
  localparam int WORD = 32;

  a_ready_in_data :
  assert property (@(posedge clk) disable iff (!rst_n) ftx_beat_ready |-> ftx_data_state);

  a_ready_every_other_at_8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftx_width8_q && ftx_beat_ready |=> !ftx_beat_ready);

  // flit beats 0 to 3 in order, skip sets only between flits
  logic [1:0] chk_next_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_idx <= 2'd0;
    end else if (!ftx_data_state) begin
      chk_next_idx <= 2'd0;
    end else if (ftx_beat_ready && txs_beat_kind == 2'd1) begin
      chk_next_idx <= txs_beat_idx + 2'd1;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftx_beat_ready && txs_beat_kind == 2'd1 |-> txs_beat_idx == chk_next_idx)
  else $error("mrt_ftx: beat %0d offered, %0d expected", txs_beat_idx, chk_next_idx);

  // With nothing offered a skip set goes out, so that too only between flits.
  // A flit cut short as the port leaves data mode for a retrain is allowed.
  a_gap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftx_beat_ready && txs_beat_kind == 2'd0 && trn_tx_mode == 2'd2 |-> chk_next_idx == 2'd0)
  else $error("mrt_ftx: no beat offered inside a flit");

  a_skip_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftx_beat_ready && txs_beat_kind == 2'd2 |-> chk_next_idx == 2'd0)
  else $error("mrt_ftx: skip set offered inside a flit");

  // scrambler state
  function automatic bit lfsr_all_nonzero(logic [LANES*LFSR_W-1:0] state);
    for (int lane = 0; lane < LANES; lane++) begin
      if (state[LFSR_W*lane+:LFSR_W] == '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_all_nonzero(ftx_lfsr_q))
  else $error("mrt_ftx: a scrambler LFSR is zero");

  // idle lanes carry zeros
  function automatic bit idle_lanes_zero(logic [PHYS-1:0] idle, logic [PHYS*WORD-1:0] data);
    for (int lane = 0; lane < PHYS; lane++) begin
      if (idle[lane] && data[WORD*lane+:WORD] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) idle_lanes_zero(ftx_tx_idle, ftx_tx_data))
  else $error("mrt_ftx: data on an idle lane");

endmodule

bind mrt_ftx mrt_ftx_chk u_mrt_ftx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ftx_data_state((ftx_state_q == ST_DATA) || ftx_decide_s1 || ftx_decide_s2),
    .ftx_width8_q  (ftx_width8_q),
    .trn_tx_mode   (trn_tx_mode),
    .ftx_beat_ready(ftx_beat_ready),
    .txs_beat_kind (txs_beat_kind),
    .txs_beat_idx  (txs_beat_idx),
    .ftx_lfsr_q    (ftx_lfsr_q),
    .ftx_tx_idle   (ftx_tx_idle),
    .ftx_tx_data   (ftx_tx_data)
);
