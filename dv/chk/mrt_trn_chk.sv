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
    input logic        trn_fatal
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
    .trn_fatal        (trn_fatal)
);
