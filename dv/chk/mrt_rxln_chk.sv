// Deskew, beat stream, descrambler and clk-side reset checks for mrt_rxln.
module mrt_rxln_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_rst_in_n,
    input logic         cross_core_rst_n,
    input logic         trn_rx_test_start,
    input logic [ 17:0] rxln_lane_locked,
    input logic [ 89:0] rxln_lane_id,
    input logic         rxln_test_done,
    input logic [ 17:0] rxln_lane_good,
    input logic [197:0] rxln_lane_errors,
    input logic         rxln_deskewed,
    input logic         rxln_active,
    input logic         rxln_align_lost,
    input logic         rxln_rx_reset,
    input logic         rx_clk,
    input logic         rx_rst_n,
    input logic         rxln_width8_rx,
    input logic [ 15:0] rxln_used,
    input logic         rxln_deskew_set,
    input logic         rxln_active_rx,
    input logic [ 15:0] rxln_log_locked,
    input logic [ 31:0] rxln_delay_q,
    input logic [287:0] rxln_map_hot_q,
    input logic [ 71:0] rxln_tap_hot_q,
    input logic [367:0] rxln_lfsr_q,
    input logic [ 10:0] rxln_window_q,
    input logic         rxln_test_start_rx,
    input logic         rxln_window_end_q,
    input logic         rxeb_wr_valid,
    input logic [  2:0] rxeb_wr_tag
);

  localparam int LANES = 16;
  localparam int LFSR_W = 23;
  localparam int PHYS = 18;
  localparam int TAPS = 4;
  localparam int DELAY_W = 2;

  // deskew: mapped lanes stay locked, each picks one tap, the latest lane waits 0
  a_used_lanes_locked :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxln_deskew_set |-> (rxln_log_locked | ~rxln_used) == '1)
  else $error("mrt_rxln: a mapped lane lost lock after deskew");

  // each used logical lane maps to one physical lane, whose tap (a cycle after the
  // delay is set) is that lane's delay
  function automatic bit picks_onehot(logic [LANES*PHYS-1:0] map_hot, logic [PHYS*TAPS-1:0] tap_hot,
                                      logic [LANES*DELAY_W-1:0] delay, logic [LANES-1:0] used);
    for (int lane = 0; lane < LANES; lane++) begin
      if (used[lane]) begin
        if (!$onehot(map_hot[PHYS*lane+:PHYS])) return 1'b0;
        for (int phys = 0; phys < PHYS; phys++) begin
          if (map_hot[PHYS*lane+phys] && tap_hot[TAPS*phys+:TAPS] !=
              TAPS'(1) << delay[DELAY_W*lane+:DELAY_W])
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_pick_onehot :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rxln_deskew_set && $past(
      rxln_deskew_set
  ) |-> picks_onehot(
      rxln_map_hot_q, rxln_tap_hot_q, rxln_delay_q, rxln_used
  ))
  else $error("mrt_rxln: a logical lane selects no physical lane or tap, or several");

  function automatic bit some_delay_zero(logic [LANES*DELAY_W-1:0] delay, logic [LANES-1:0] used);
    for (int lane = 0; lane < LANES; lane++) begin
      if (used[lane] && delay[DELAY_W*lane+:DELAY_W] == '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_latest_lane_undelayed :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rxln_deskew_set |-> some_delay_zero(
      rxln_delay_q, rxln_used
  ))
  else $error("mrt_rxln: every mapped lane is delayed");

  a_window_bound :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) rxln_window_q <= 11'd1024);

  // Every done passed to training closes a full window of 1,024 words opened
  // by the latest trn_rx_test_start before it. The starts are counted on clk,
  // and each window takes the count when its start reaches rx_clk. A receive
  // reset drops an open window but not the last done, which the clk side can
  // still deliver in the cycles before its own reset.
  localparam int WINDOW_WORDS = 1024;

  int starts_sent = 0;
  int window_start = -1;
  int window_words = 0;
  int done_start = -1;
  int done_words = 0;

  always_ff @(posedge clk) begin
    if (rst_n && trn_rx_test_start) starts_sent <= starts_sent + 1;
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      window_start <= -1;
      window_words <= 0;
    end else if (rxln_test_start_rx) begin
      window_start <= starts_sent;
      window_words <= 0;
    end else if (window_words < WINDOW_WORDS + 1) begin
      window_words <= window_words + 1;
    end
  end

  always_ff @(posedge rx_clk) begin
    if (rx_rst_n && rxln_window_end_q) begin
      done_start <= window_start;
      done_words <= window_words;
    end
  end

  a_done_own_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxln_test_done |-> done_start == starts_sent && done_words == WINDOW_WORDS)
  else $error("mrt_rxln: done of a window of start %0d after %0d words, latest start %0d",
              done_start, done_words, starts_sent);

  // beat stream into the elastic buffer
  a_one_write_per_two_at_8 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxln_width8_rx && rxeb_wr_valid |=> !rxeb_wr_valid)
  else $error("mrt_rxln: back-to-back writes at 8 lanes");

  a_skip_tag_index_zero :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxeb_wr_valid && rxeb_wr_tag[2] |-> rxeb_wr_tag[1:0] == 2'd0);

  logic [1:0] chk_next_idx;
  logic       chk_active_q;

  // The count restarts only after two cycles outside ACTIVE. At 16 lanes the last beat of
  // an active period can still be written in the second of them.
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= rxln_active_rx;
    end
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      chk_next_idx <= 2'd0;
    end else if (!rxln_active_rx && !chk_active_q && !rxeb_wr_valid) begin
      chk_next_idx <= 2'd0;
    end else if (rxeb_wr_valid && !rxeb_wr_tag[2]) begin
      chk_next_idx <= rxeb_wr_tag[1:0] + 2'd1;
    end
  end

  a_beat_order :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxeb_wr_valid && !rxeb_wr_tag[2] |-> rxeb_wr_tag[1:0] == chk_next_idx)
  else $error("mrt_rxln: beat %0d written, %0d expected", rxeb_wr_tag[1:0], chk_next_idx);

  a_skip_at_boundary :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxeb_wr_valid && rxeb_wr_tag[2] |-> chk_next_idx == 2'd0)
  else $error("mrt_rxln: skip beat inside a flit");

  a_write_when_active :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      !rxln_width8_rx && rxeb_wr_valid |-> $past(rxln_active_rx, 2))
  else $error("mrt_rxln: beat written outside the active state");

  // At 8 lanes a beat is written in the word time of its second word.
  a_write_when_active_8 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxln_width8_rx && rxeb_wr_valid |-> rxln_active_rx && $past(rxln_active_rx))
  else $error("mrt_rxln: beat written outside the active state at 8 lanes");

  // descrambler state
  function automatic bit lfsr_all_nonzero(logic [LANES*LFSR_W-1:0] state);
    for (int lane = 0; lane < LANES; lane++) begin
      if (state[LFSR_W*lane+:LFSR_W] == '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_lfsr_nonzero :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) lfsr_all_nonzero(rxln_lfsr_q))
  else $error("mrt_rxln: a descrambler LFSR is zero");

  // clk-side outputs
  // mrt_trn takes only rst_n, so the clk side may move only at a rising edge
  // of clk, a receive reset included. Only the core reset, which holds
  // mrt_trn too, may clear them in between.
  mrt_clk_edge_chk #(
      .WIDTH($bits({rxln_lane_locked, rxln_lane_id, rxln_test_done, rxln_lane_good,
                    rxln_lane_errors, rxln_deskewed, rxln_active, rxln_align_lost, rxln_rx_reset})),
      .WHAT ("mrt_rxln: clk-side output")
  ) u_clk_side_on_clk_edge (
      .clk    (clk),
      .rst_n  (rst_n),
      .watched({
        rxln_lane_locked,
        rxln_lane_id,
        rxln_test_done,
        rxln_lane_good,
        rxln_lane_errors,
        rxln_deskewed,
        rxln_active,
        rxln_align_lost,
        rxln_rx_reset
      })
  );

  // the clk side is in reset from the third rising edge after the receive reset
  int rx_reset_edges = 0;

  always @(posedge clk) begin
    rx_reset_edges = rx_rst_in_n ? 0 : rx_reset_edges + 1;
  end

  always @(negedge clk) begin
    if (rst_n && rx_reset_edges >= 3) begin
      a_clk_side_reset_after_rx_reset :
      assert (!cross_core_rst_n && !rxln_active && !rxln_deskewed && !rxln_test_done)
      else $error("mrt_rxln: clk side not cleared %0d rising edges after rx_rst_n fell",
                  rx_reset_edges);
    end
  end

  // cover points
  function automatic int delay_spread(logic [LANES*DELAY_W-1:0] delay, logic [LANES-1:0] used);
    int low = 3;
    int high = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (used[lane]) begin
        if (int'(delay[DELAY_W*lane+:DELAY_W]) < low) low = int'(delay[DELAY_W*lane+:DELAY_W]);
        if (int'(delay[DELAY_W*lane+:DELAY_W]) > high) high = int'(delay[DELAY_W*lane+:DELAY_W]);
      end
    end
    return high - low;
  endfunction

  // Two words between the earliest and the latest lane take more than 32 UI of
  // skew, up to the 64 UI limit.
  cp_skew_max :
  cover property (@(posedge rx_clk) disable iff (!rx_rst_n)
      rxln_deskew_set && rxln_active_rx && delay_spread(
      rxln_delay_q, rxln_used
  ) >= 2);

endmodule

bind mrt_rxln mrt_rxln_chk u_mrt_rxln_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_rst_in_n     (rx_rst_n),
    .cross_core_rst_n(u_cross.cross_core_rst_n),
    .trn_rx_test_start(trn_rx_test_start),
    .rxln_lane_locked(rxln_lane_locked),
    .rxln_lane_id    (rxln_lane_id),
    .rxln_test_done  (rxln_test_done),
    .rxln_lane_good  (rxln_lane_good),
    .rxln_lane_errors(rxln_lane_errors),
    .rxln_deskewed   (rxln_deskewed),
    .rxln_active     (rxln_active),
    .rxln_align_lost (rxln_align_lost),
    .rxln_rx_reset   (rxln_rx_reset),
    .rx_clk          (rx_clk),
    .rx_rst_n        (rxln_rx_rst_n),
    .rxln_width8_rx  (rxln_width8_rx),
    .rxln_used       (rxln_used),
    .rxln_deskew_set (rxln_ds_q >= DS_CHECK),
    .rxln_active_rx  (rxln_active_rx),
    .rxln_log_locked (rxln_log_locked),
    .rxln_delay_q    (rxln_delay_q),
    .rxln_map_hot_q  (rxln_map_hot_q),
    .rxln_tap_hot_q  (rxln_tap_hot_q),
    .rxln_lfsr_q     (rxln_lfsr_q),
    .rxln_window_q   (rxln_window_q),
    .rxln_test_start_rx(rxln_test_start_rx),
    .rxln_window_end_q(rxln_window_end_q),
    .rxeb_wr_valid   (rxeb_wr_valid),
    .rxeb_wr_tag     (rxeb_wr_tag)
);
