// Protocol and invariant checks for mrt_trn.
module mrt_trn_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] trn_rx_mode,
    input logic [79:0] trn_rx_map,
    input logic        trn_rx_test_start,
    input logic [ 1:0] trn_tx_mode,
    input logic [17:0] trn_tx_lanes,
    input logic [79:0] trn_tx_map,
    input logic        trn_sb_tx_valid,
    input logic [51:0] trn_sb_tx_msg,
    input logic        sb_trn_tx_ready,
    input logic [ 3:0] trn_state,
    input logic        trn_active,
    input logic        trn_width8,
    input logic        trn_kept,
    input logic        trn_hop_clear,
    input logic        trn_retrain_start,
    input logic        trn_link_down,
    input logic        trn_fatal,
    input logic        csr_trn_retrain,
    input logic [ 7:0] csr_trn_err_limit,
    input logic [15:0] csr_trn_idle_limit,
    input logic [17:0] rx_detect,
    input logic [ 2:0] trn_err_event,
    input logic        trn_progress,
    input logic        trn_good_flit,
    input logic        rxln_align_lost,
    input logic        sb_trn_rx_valid,
    input logic [51:0] sb_trn_rx_msg,
    input logic        trn_lane_loss,
    input logic [ 3:0] trn_step,
    input logic [ 2:0] trn_phase,
    input logic        rxln_rx_reset,
    input logic        rxln_test_done,
    input logic        rxln_active,
    input logic        ftx_data_active,
    input logic        trn_lanes_capture
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit map_in_lanes(input logic [79:0] map, input logic [17:0] lanes,
                                      input logic width8);
    logic [17:0] seen = '0;
    for (int logical = 0; logical < (width8 ? 8 : 16); logical++) begin
      int lane = int'(map[logical*5+:5]);
      if (lane > 17 || !lanes[lane] || seen[lane]) return 0;
      seen[lane] = 1'b1;
    end
    return 1;
  endfunction

  function automatic bit map_distinct(input logic [79:0] map, input logic width8);
    logic [17:0] seen = '0;
    for (int logical = 0; logical < (width8 ? 8 : 16); logical++) begin
      int lane = int'(map[logical*5+:5]);
      if (lane > 17 || seen[lane]) return 0;
      seen[lane] = 1'b1;
    end
    return 1;
  endfunction

  // sideband client handshake
  a_msg_held :
  assert property (trn_sb_tx_valid && !sb_trn_tx_ready |=> trn_sb_tx_valid && $stable(
      trn_sb_tx_msg
  ));

  a_msg_opcode :
  assert property (trn_sb_tx_valid |-> trn_sb_tx_msg[3:0] inside {4'h5, 4'h6});

  // every TRN_DETECT offers NULL_OK (body bit 5)
  a_detect_null_ok :
  assert property (trn_sb_tx_valid && trn_sb_tx_msg[7:0] == 8'h05 |-> trn_sb_tx_msg[9]);

  // event pulses
  a_clear_pulse :
  assert property (trn_hop_clear |=> !trn_hop_clear);
  a_down_pulse :
  assert property (trn_link_down |=> !trn_link_down);
  a_fatal_pulse :
  assert property (trn_fatal |=> !trn_fatal);
  a_retrain_pulse :
  assert property (trn_retrain_start |=> !trn_retrain_start);
  a_test_pulse :
  assert property (trn_rx_test_start |=> !trn_rx_test_start);
  a_fatal_is_down :
  assert property (trn_fatal |-> trn_link_down && trn_hop_clear);
  a_down_clears :
  assert property (trn_link_down |-> trn_hop_clear);

  // modes and maps
  a_state_legal :
  assert property (trn_state <= 4'd7);
  a_active_state :
  assert property (trn_active |-> trn_state == 4'd5 && trn_kept);
  a_active_modes :
  assert property (trn_active |-> trn_tx_mode == 2'd2 && trn_rx_mode == 2'd2);
  a_idle_no_lanes :
  assert property (trn_tx_mode == 2'd0 |-> trn_tx_lanes == '0);
  a_test_in_train :
  assert property (trn_rx_test_start |-> trn_rx_mode == 2'd1);
  a_data_lane_count :
  assert property (trn_tx_mode == 2'd2 |-> $countones(trn_tx_lanes) == (trn_width8 ? 8 : 16));
  a_tx_map_on_lanes :
  assert property (trn_tx_mode == 2'd2 |-> map_in_lanes(trn_tx_map, trn_tx_lanes, trn_width8));
  a_rx_map_distinct :
  assert property (trn_rx_mode == 2'd2 |-> map_distinct(trn_rx_map, trn_width8));
  a_maps_fixed_active :
  assert property (trn_active && $past(
      trn_active
  ) |-> $stable(
      trn_rx_map
  ) && $stable(
      trn_tx_map
  ) && $stable(
      trn_tx_lanes
  ) && $stable(
      trn_width8
  ));

  // lane test results and receive resets
  localparam logic [3:0] LS_LANE_TEST = 4'd2;
  localparam logic [3:0] LS_ALIGN = 4'd4;
  localparam logic [2:0] LT_LOCK = 3'd0;
  localparam logic [2:0] LT_TEST = 3'd1;
  localparam logic [2:0] LT_MASK = 3'd2;
  localparam logic [2:0] AL_DATA = 3'd1;
  localparam int LOCK_WAIT_MAX = 8192;
  localparam int SDS_WAIT_MAX = 1024;
  // a 1,024-word window, with room for a receive clock up to 5% fast
  localparam int WINDOW_MIN = 960;

  logic        test_armed;
  logic        align_reset;
  logic [13:0] lock_wait;
  logic [10:0] sds_wait;
  logic [10:0] test_age;
  logic        rx_gone;
  logic        in_lock;
  logic        in_sds_wait;

  assign rx_gone = rxln_rx_reset || rxln_align_lost;
  assign in_lock = trn_step == LS_LANE_TEST && trn_phase == LT_LOCK;
  assign in_sds_wait = trn_step == LS_ALIGN && trn_phase == AL_DATA && ftx_data_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_armed <= 1'b0;
      align_reset <= 1'b0;
      lock_wait <= '0;
      sds_wait <= '0;
      test_age <= '0;
    end else begin
      if (rxln_rx_reset) test_armed <= 1'b0;
      else if (trn_rx_test_start) test_armed <= 1'b1;
      if (trn_step != LS_ALIGN) align_reset <= 1'b0;
      else if (rx_gone) align_reset <= 1'b1;
      if (!in_lock || rx_gone) lock_wait <= '0;
      else if (lock_wait != '1) lock_wait <= lock_wait + 14'd1;
      if (!in_sds_wait || rx_gone) sds_wait <= '0;
      else if (sds_wait != '1) sds_wait <= sds_wait + 11'd1;
      if (trn_rx_test_start) test_age <= '0;
      else if (test_age != '1) test_age <= test_age + 11'd1;
    end
  end

  // a lane count add is the result training takes, and nothing else
  a_capture_in_test :
  assert property (trn_lanes_capture |-> rxln_test_done && trn_step == LS_LANE_TEST &&
      trn_phase == LT_TEST);
  a_capture_taken :
  assert property (trn_lanes_capture |=> trn_step == LS_LANE_TEST && trn_phase == LT_MASK);
  // the result taken is that of a full window opened by the latest start
  a_capture_own_window :
  assert property (trn_lanes_capture |-> !trn_rx_test_start && test_age >= 11'(WINDOW_MIN));
  a_mask_captured :
  assert property (trn_step == LS_LANE_TEST && trn_phase == LT_MASK |-> $past(trn_lanes_capture));

  // no wait on a window that a receive reset cleared
  a_test_after_reset :
  assert property (trn_step == LS_LANE_TEST && trn_phase == LT_TEST && !rxln_rx_reset |->
      test_armed || trn_rx_test_start);

  // the window starts within 8,192 cycles of the front end leaving reset
  a_lock_wait_bound :
  assert property (in_lock |-> lock_wait < 14'(LOCK_WAIT_MAX));

  // after a receive reset in ALIGN, an SDS or a retrain within 1,024 cycles of our own SDS
  a_sds_wait_bound :
  assert property (in_sds_wait && align_reset && !rxln_active |-> sds_wait < 11'(SDS_WAIT_MAX));

  // cover points
  localparam int RECENT = 32;
  localparam int AGE_W = 8;
  localparam int IDLE_W = 20;
  localparam int SLOT_CYCLES = 4;
  localparam logic [3:0] OP_TRN = 4'h5;
  localparam logic [3:0] TRN_DETECT = 4'd0;

  // physical receive lanes carrying a logical lane
  logic [17:0] used_rx;

  always_comb begin
    used_rx = '0;
    for (int logical = 0; logical < 16; logical++) begin
      if ((!trn_width8 || logical < 8) && trn_rx_map[logical*5+:5] < 5'd18)
        used_rx[trn_rx_map[logical*5+:5]] = 1'b1;
    end
  end

  // The retrain cause is not a port, so each trigger is tracked by the age of
  // its last event and a retrain start is matched to the events just before it.
  logic [AGE_W-1:0] ctrl_age;
  logic [AGE_W-1:0] nbr_detect_age;
  logic [AGE_W-1:0] lane_detect_age;
  logic [AGE_W-1:0] align_age;
  logic [IDLE_W-1:0] idle_cycles;
  logic [9:0] err_count;
  logic [17:0] detect_q;
  logic nbr_detect;
  logic lane_dropped;

  assign nbr_detect = sb_trn_rx_valid && sb_trn_rx_msg[3:0] == OP_TRN && sb_trn_rx_msg[7:4] == TRN_DETECT;
  assign lane_dropped = trn_active && |(detect_q & ~rx_detect & used_rx);

  function automatic logic [AGE_W-1:0] age_step(input logic event_now, input logic [AGE_W-1:0] age);
    if (event_now) return '0;
    if (age == '1) return age;
    return age + AGE_W'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_age <= '1;
      nbr_detect_age <= '1;
      lane_detect_age <= '1;
      align_age <= '1;
      idle_cycles <= '0;
      err_count <= '0;
      detect_q <= '0;
    end else begin
      ctrl_age <= age_step(csr_trn_retrain && trn_active, ctrl_age);
      nbr_detect_age <= age_step(nbr_detect, nbr_detect_age);
      lane_detect_age <= age_step(lane_dropped, lane_detect_age);
      align_age <= age_step(rxln_align_lost, align_age);
      detect_q <= rx_detect;
      if (!trn_active || trn_good_flit) idle_cycles <= '0;
      else if (idle_cycles != '1) idle_cycles <= idle_cycles + IDLE_W'(1);
      if (!trn_active || trn_progress) err_count <= '0;
      else if (err_count < 10'd1000) err_count <= err_count + 10'($countones(trn_err_event));
    end
  end

  // a retrain trigger counts only in ACTIVE, so the wake from low power is left out
  logic active_q;
  logic was_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= trn_active;
  end

  assign was_active = trn_active || active_q;

  logic other_ctrl;
  logic other_nbr;
  logic other_lane;
  logic other_align;

  assign other_ctrl  = ctrl_age < AGE_W'(RECENT);
  assign other_nbr   = nbr_detect_age < AGE_W'(RECENT);
  assign other_lane  = lane_detect_age < AGE_W'(RECENT);
  assign other_align = align_age < AGE_W'(RECENT);

  cp_retrain_err_limit :
  cover property (trn_retrain_start && was_active && csr_trn_err_limit != 0 &&
      err_count >= 10'(csr_trn_err_limit) && !other_ctrl && !other_nbr && !other_lane && !other_align);

  cp_retrain_idle :
  cover property (trn_retrain_start && was_active && csr_trn_idle_limit != 0 &&
      idle_cycles >= IDLE_W'(csr_trn_idle_limit) * IDLE_W'(SLOT_CYCLES) &&
      !other_ctrl && !other_nbr && !other_lane && !other_align);

  cp_retrain_lane_detect :
  cover property (trn_retrain_start && was_active && other_lane && !other_ctrl && !other_nbr);

  cp_retrain_align_lost :
  cover property (trn_retrain_start && was_active && other_align && !other_ctrl && !other_nbr && !other_lane);

  cp_retrain_ctrl :
  cover property (trn_retrain_start && was_active && other_ctrl && !other_nbr && !other_lane && !other_align);

  cp_retrain_nbr_detect :
  cover property (trn_retrain_start && was_active && other_nbr && !other_ctrl && !other_lane && !other_align);

  cp_err_lane_loss :
  cover property (trn_lane_loss);

  cp_err_no_progress :
  cover property (trn_fatal);

  // a reversed receive map that carries a logical lane on spare lane 16 or 17
  function automatic bit map_reversed(input logic [79:0] map, input logic width8);
    for (int logical = 0; logical + 1 < (width8 ? 8 : 16); logical++) begin
      if (map[logical*5+:5] <= map[(logical+1)*5+:5]) return 0;
    end
    return 1;
  endfunction

  cp_reversal_spare :
  cover property (trn_active && map_reversed(trn_rx_map, trn_width8) && (used_rx[16] || used_rx[17]));

endmodule

bind mrt_trn mrt_trn_chk u_mrt_trn_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .trn_rx_mode      (trn_rx_mode),
    .trn_rx_map       (trn_rx_map),
    .trn_rx_test_start(trn_rx_test_start),
    .trn_tx_mode      (trn_tx_mode),
    .trn_tx_lanes     (trn_tx_lanes),
    .trn_tx_map       (trn_tx_map),
    .trn_sb_tx_valid  (trn_sb_tx_valid),
    .trn_sb_tx_msg    (trn_sb_tx_msg),
    .sb_trn_tx_ready  (sb_trn_tx_ready),
    .trn_state        (trn_state),
    .trn_active       (trn_active),
    .trn_width8       (trn_width8),
    .trn_kept         (trn_kept),
    .trn_hop_clear    (trn_hop_clear),
    .trn_retrain_start(trn_retrain_start),
    .trn_link_down    (trn_link_down),
    .trn_fatal        (trn_fatal),
    .csr_trn_retrain  (csr_trn_retrain),
    .csr_trn_err_limit(csr_trn_err_limit),
    .csr_trn_idle_limit(csr_trn_idle_limit),
    .rx_detect        (rx_detect),
    .trn_err_event    (trn_err_event),
    .trn_progress     (trn_progress),
    .trn_good_flit    (trn_good_flit),
    .rxln_align_lost  (rxln_align_lost),
    .sb_trn_rx_valid  (sb_trn_rx_valid),
    .sb_trn_rx_msg    (sb_trn_rx_msg),
    .trn_lane_loss    (trn_lane_loss),
    .trn_step         (trn_step),
    .trn_phase        (trn_phase),
    .rxln_rx_reset    (rxln_rx_reset),
    .rxln_test_done   (rxln_test_done),
    .rxln_active      (rxln_active),
    .ftx_data_active  (ftx_data_active),
    .trn_lanes_capture(trn_lanes_capture)
);
