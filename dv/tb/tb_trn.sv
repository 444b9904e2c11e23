// Link training of two ports back to back, with stand-ins for the lane front end and transmitter.
module tb_trn;
  timeunit 1ns; timeprecision 1ps;

  /* verilator lint_off BLKSEQ */  // models and monitors keep their state in blocking variables
  /* verilator lint_off PROCASSINIT */  // counters and model state start from their declarations
  /* verilator lint_off UNUSEDSIGNAL */  // side and direction indices use only their low bit

  localparam int LANES = 18;
  localparam int SIDES = 2;
  localparam int SB_DELAY = 3;
  localparam int LOCK_CYCLES = 40;
  localparam int TEST_CYCLES = 1100;
  localparam int DESKEW_CYCLES = 30;
  localparam int SDS_CYCLES = 12;
  localparam int SILENT_LOST = 2000;
  localparam int DOWN_WAIT = 4096;
  localparam int STEP_TIMEOUT = 65536;

  localparam logic [3:0] ST_DOWN = 4'd0;
  localparam logic [3:0] ST_DETECT = 4'd1;
  localparam logic [3:0] ST_RETRAIN = 4'd6;

  // ---------------------------------------------------------------------
  // options and randomness
  // ---------------------------------------------------------------------
  int unsigned seed = 1;
  string scen = "straight";
  longint cycle_limit = 600_000;
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rand_below(input int unsigned bound);
    return rand32() % bound;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scen=%s", scen));
    void'($value$plusargs("cycles=%d", cycle_limit));
    rng_state = 64'h2545_F491_4F6C_DD1D ^ {32'd0, seed};
  end

  // ---------------------------------------------------------------------
  // clock, resets, watchdog
  // ---------------------------------------------------------------------
  logic   clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers sample the resets in disable iff
  logic   rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers sample the resets in disable iff
  logic   trn_rst_n    [SIDES] = '{1'b0, 1'b0};
  /* verilator lint_on SYNCASYNCNET */
  longint cycle = 0;
  int     errors = 0;

  initial forever #1.111 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "FAIL tb_trn %s: watchdog after %0d cycles", scen, cycle);
  end

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s at cycle %0d", what, cycle);
  endtask

  // ---------------------------------------------------------------------
  // DUTs, side 0 is port A
  // ---------------------------------------------------------------------
  logic                sb_wire_clk  [SIDES];
  logic                sb_wire_data [SIDES];
  logic [SB_DELAY-1:0] sb_line_clk  [SIDES];
  logic [SB_DELAY-1:0] sb_line_data [SIDES];

  logic                trn_sb_valid [SIDES];
  logic [        51:0] trn_sb_msg   [SIDES];
  logic                sb_trn_ready [SIDES];
  logic                sb_trn_valid [SIDES];
  logic [        51:0] sb_trn_msg   [SIDES];
  logic                sb_csr_ready [SIDES];
  logic                sb_csr_valid [SIDES];
  logic [        51:0] sb_csr_msg   [SIDES];
  logic                sb_fwd_ready [SIDES];
  logic                sb_fwd_valid [SIDES];
  logic [        51:0] sb_fwd_msg   [SIDES];
  logic                sb_err       [SIDES];

  // A side with strip_null set sees its neighbor's TRN_DETECT with NULL_OK
  // (body bit 5, message bit 9) cleared, as from a neighbor without it.
  bit                  strip_null   [SIDES] = '{0, 0};
  logic [        51:0] trn_rx_msg   [SIDES];

  logic                enable       [SIDES];
  logic                force_retrain[SIDES];
  logic [         7:0] err_limit    [SIDES];
  logic [         3:0] retrain_limit[SIDES];
  logic [        15:0] idle_limit   [SIDES];
  logic                lp_sleep     [SIDES];
  logic                lp_wake      [SIDES];
  logic [        17:0] rx_detect    [SIDES];
  logic [         2:0] err_event    [SIDES];
  logic                progress     [SIDES];
  logic                good_flit    [SIDES];

  logic [        17:0] lane_locked  [SIDES];
  logic [        89:0] lane_id      [SIDES];
  logic                test_done    [SIDES];
  logic [        17:0] lane_good    [SIDES];
  logic                deskewed     [SIDES];
  logic                rx_active    [SIDES];
  logic                align_lost   [SIDES];
  logic                rx_reset     [SIDES];
  logic                data_active  [SIDES];

  logic [         1:0] rx_mode      [SIDES];
  logic                rx_width8    [SIDES];
  logic [        79:0] rx_map       [SIDES];
  logic                test_start   [SIDES];
  logic [         1:0] tx_mode      [SIDES];
  logic [        17:0] tx_lanes     [SIDES];
  logic                tx_width8    [SIDES];
  logic [        79:0] tx_map       [SIDES];
  logic [         3:0] state        [SIDES];
  logic                active       [SIDES];
  logic                width8       [SIDES];
  logic                kept         [SIDES];
  logic                null_ok      [SIDES];
  logic [        17:0] rx_lanes     [SIDES];
  logic                hop_clear    [SIDES];
  logic                retrain_start[SIDES];
  logic                lane_loss    [SIDES];
  logic                link_down    [SIDES];
  logic                fatal        [SIDES];
  logic                lanes_capture[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    always @(posedge clk) begin
      sb_line_clk[s]  <= {sb_line_clk[s][SB_DELAY-2:0], sb_wire_clk[s]};
      sb_line_data[s] <= {sb_line_data[s][SB_DELAY-2:0], sb_wire_data[s]};
    end

    mrt_sb u_sb (
        .clk            (clk),
        .rst_n          (rst_n),
        .sb_tx_clk      (sb_wire_clk[s]),
        .sb_tx_data     (sb_wire_data[s]),
        .sb_rx_clk      (sb_line_clk[1-s][SB_DELAY-1]),
        .sb_rx_data     (sb_line_data[1-s][SB_DELAY-1]),
        .trn_sb_tx_valid(trn_sb_valid[s]),
        .trn_sb_tx_msg  (trn_sb_msg[s]),
        .sb_trn_tx_ready(sb_trn_ready[s]),
        .sb_trn_rx_valid(sb_trn_valid[s]),
        .sb_trn_rx_msg  (sb_trn_msg[s]),
        .csr_sb_tx_valid(1'b0),
        .csr_sb_tx_msg  (52'd0),
        .sb_csr_tx_ready(sb_csr_ready[s]),
        .sb_csr_rx_valid(sb_csr_valid[s]),
        .sb_csr_rx_msg  (sb_csr_msg[s]),
        .fwd_sb_tx_valid(1'b0),
        .fwd_sb_tx_msg  (52'd0),
        .sb_fwd_tx_ready(sb_fwd_ready[s]),
        .sb_fwd_rx_valid(sb_fwd_valid[s]),
        .sb_fwd_rx_msg  (sb_fwd_msg[s]),
        .fwd_sb_rx_ready(1'b1),
        .sb_err         (sb_err[s])
    );

    assign trn_rx_msg[s] = (strip_null[s] && sb_trn_msg[s][7:0] == 8'h05) ?
        (sb_trn_msg[s] & ~(52'd1 << 9)) : sb_trn_msg[s];

    mrt_trn u_trn (
        .clk                  (clk),
        .rst_n                (trn_rst_n[s]),
        .csr_trn_enable       (enable[s]),
        .csr_trn_retrain      (force_retrain[s]),
        .csr_trn_err_limit    (err_limit[s]),
        .csr_trn_retrain_limit(retrain_limit[s]),
        .csr_trn_idle_limit   (idle_limit[s]),
        .lpc_trn_sleep        (lp_sleep[s]),
        .lpc_trn_wake         (lp_wake[s]),
        .rx_detect            (rx_detect[s]),
        .trn_err_event        (err_event[s]),
        .trn_progress         (progress[s]),
        .trn_good_flit        (good_flit[s]),
        .trn_rx_mode          (rx_mode[s]),
        .trn_rx_width8        (rx_width8[s]),
        .trn_rx_map           (rx_map[s]),
        .trn_rx_test_start    (test_start[s]),
        .rxln_lane_locked     (lane_locked[s]),
        .rxln_lane_id         (lane_id[s]),
        .rxln_test_done       (test_done[s]),
        .rxln_lane_good       (lane_good[s]),
        .rxln_deskewed        (deskewed[s]),
        .rxln_active          (rx_active[s]),
        .rxln_align_lost      (align_lost[s]),
        .rxln_rx_reset        (rx_reset[s]),
        .trn_tx_mode          (tx_mode[s]),
        .trn_tx_lanes         (tx_lanes[s]),
        .trn_tx_width8        (tx_width8[s]),
        .trn_tx_map           (tx_map[s]),
        .ftx_data_active      (data_active[s]),
        .trn_sb_tx_valid      (trn_sb_valid[s]),
        .trn_sb_tx_msg        (trn_sb_msg[s]),
        .sb_trn_tx_ready      (sb_trn_ready[s]),
        .sb_trn_rx_valid      (sb_trn_valid[s]),
        .sb_trn_rx_msg        (trn_rx_msg[s]),
        .trn_state            (state[s]),
        .trn_active           (active[s]),
        .trn_width8           (width8[s]),
        .trn_kept             (kept[s]),
        .trn_nbr_null_ok      (null_ok[s]),
        .trn_rx_lanes         (rx_lanes[s]),
        .trn_lanes_capture    (lanes_capture[s]),
        .trn_hop_clear        (hop_clear[s]),
        .trn_retrain_start    (retrain_start[s]),
        .trn_lane_loss        (lane_loss[s]),
        .trn_link_down        (link_down[s]),
        .trn_fatal            (fatal[s])
    );
  end

  // ---------------------------------------------------------------------
  // lanes between the sides
  // ---------------------------------------------------------------------
  // wire_to[x][t]: receive lane on the far side carrying transmit lane t of side x
  int wire_to[SIDES][LANES];
  bit dead[SIDES][LANES];  // [x][t] never locks
  bit noisy[SIDES][LANES];  // [x][t] locks but fails the lane test
  bit undetected[SIDES][LANES];  // [r][p] receive lane without detect

  function automatic int source_lane(input int r, input int p);
    for (int t = 0; t < LANES; t++) if (wire_to[1-r][t] == p) return t;
    return -1;
  endfunction

  function automatic bit lane_usable(input int x, input int t);
    return wire_to[x][t] >= 0 && !dead[x][t] && !undetected[1-x][wire_to[x][t]];
  endfunction

  // ---------------------------------------------------------------------
  // stand-ins for the receive front end and the transmitter
  // ---------------------------------------------------------------------
  // Like mrt_rxln, the lane test window runs on until its end once started,
  // whatever the mode, and only a receive reset clears it. A reset also drops
  // lock and deskew, and sets align_lost until the mode leaves data. The
  // deskew needs training sets, and the SDS is seen only if the lanes are
  // deskewed when it passes.
  int lock_time[SIDES][LANES];
  int test_left[SIDES] = '{0, 0};
  // what was left of the window, and whether its done was out, at the last start
  int left_at_start[SIDES] = '{0, 0};
  bit done_at_start[SIDES] = '{0, 0};
  bit test_lost[SIDES][LANES];
  int deskew_time[SIDES] = '{0, 0};
  bit sds_seen[SIDES] = '{0, 0};
  bit sds_out[SIDES] = '{0, 0};
  bit lost_held[SIDES] = '{0, 0};
  int silent_time[SIDES] = '{0, 0};
  int ftx_time[SIDES] = '{0, 0};
  bit stop_flits[SIDES] = '{0, 0};
  bit force_align_lost[SIDES] = '{0, 0};
  bit progress_on = 1'b1;
  longint lit_from[SIDES] = '{0, 0};  // training sets reach this side's lanes from this cycle

  initial begin
    lock_time = '{default: 0};
    test_lost = '{default: 0};
    rx_reset  = '{1'b0, 1'b0};
  end

  always @(posedge clk) begin
    // transmitter: training set in progress, then SDS
    for (int x = 0; x < SIDES; x++) begin
      ftx_time[x] = (tx_mode[x] == 2'd2) ? ftx_time[x] + 1 : 0;
      sds_out[x] = (ftx_time[x] == SDS_CYCLES);
      data_active[x] <= (ftx_time[x] >= SDS_CYCLES);
    end

    for (int r = 0; r < SIDES; r++) begin
      automatic int x = 1 - r;
      automatic bit consistent;
      automatic int width;

      // lane alignment and lane test
      for (int p = 0; p < LANES; p++) begin
        automatic int t = source_lane(r, p);
        automatic bit lit = t >= 0 && lane_usable(x, t) && tx_mode[x] == 2'd1 && tx_lanes[x][t] &&
            cycle >= lit_from[r];
        rx_detect[r][p] <= (t >= 0) && !undetected[r][p];
        lock_time[r][p] = (rx_mode[r] == 2'd1 && lit && !rx_reset[r]) ? lock_time[r][p] + 1 : 0;
        lane_locked[r][p]  <= (lock_time[r][p] >= LOCK_CYCLES);
        lane_id[r][p*5+:5] <= (lock_time[r][p] >= LOCK_CYCLES) ? 5'(t) : 5'd31;
        if (test_left[r] > 0 && lock_time[r][p] < LOCK_CYCLES) test_lost[r][p] = 1'b1;
      end
      test_done[r] <= 1'b0;
      if (rx_reset[r]) begin
        test_left[r] = 0;
      end else if (test_start[r]) begin
        left_at_start[r] = test_left[r];
        done_at_start[r] = test_done[r];
        test_left[r] = TEST_CYCLES;
        for (int p = 0; p < LANES; p++) test_lost[r][p] = 1'b0;
      end else if (test_left[r] > 0) begin
        test_left[r]--;
        if (test_left[r] == 0) begin
          test_done[r] <= 1'b1;
          for (int p = 0; p < LANES; p++) begin
            automatic int t = source_lane(r, p);
            lane_good[r][p] <= !test_lost[r][p] && lock_time[r][p] >= LOCK_CYCLES && !noisy[x][t];
          end
        end
      end

      if (rx_reset[r]) lost_held[r] = 1'b1;
      else if (rx_mode[r] != 2'd2) lost_held[r] = 1'b0;

      // data mode: deskew only when our map matches what the neighbor sends
      if (rx_mode[r] == 2'd2 && !rx_reset[r]) begin
        width = rx_width8[r] ? 8 : 16;
        consistent = (rx_width8[r] == tx_width8[x]) && (tx_mode[x] != 2'd0);
        for (int logical = 0; logical < width; logical++) begin
          automatic int p = int'(rx_map[r][logical*5+:5]);
          automatic int t = int'(tx_map[x][logical*5+:5]);
          if (p >= LANES || t >= LANES || source_lane(
                  r, p
              ) != t || !tx_lanes[x][t] || !lane_usable(
                  x, t
              ))
            consistent = 1'b0;
        end
        if (!consistent) deskew_time[r] = 0;
        else if (tx_mode[x] == 2'd1 || deskew_time[r] >= DESKEW_CYCLES) deskew_time[r]++;
        if (deskew_time[r] >= DESKEW_CYCLES && sds_out[x]) sds_seen[r] = 1'b1;
        silent_time[r] = (sds_seen[r] && tx_mode[x] == 2'd0) ? silent_time[r] + 1 : 0;
        deskewed[r]   <= (deskew_time[r] >= DESKEW_CYCLES);
        rx_active[r]  <= sds_seen[r];
        align_lost[r] <= (silent_time[r] >= SILENT_LOST) || force_align_lost[r] || lost_held[r];
      end else begin
        deskew_time[r] = 0;
        sds_seen[r] = 1'b0;
        silent_time[r] = 0;
        deskewed[r]   <= 1'b0;
        rx_active[r]  <= 1'b0;
        align_lost[r] <= lost_held[r];
      end

      // link layer activity
      good_flit[r] <= active[r] && tx_mode[x] == 2'd2 && !stop_flits[r] && (cycle % 4 == 0);
      progress[r]  <= progress_on && active[r] && active[x] && (cycle % 128 == 64 * r);
    end
  end

  // ---------------------------------------------------------------------
  // event monitor
  // ---------------------------------------------------------------------
  int            n_clear       [SIDES] = '{0, 0};
  int            n_down        [SIDES] = '{0, 0};
  int            n_fatal       [SIDES] = '{0, 0};
  int            n_retrain     [SIDES] = '{0, 0};
  int            n_lane_loss   [SIDES] = '{0, 0};
  int            n_up          [SIDES] = '{0, 0};
  int            n_detect_rx   [SIDES] = '{0, 0};
  int            n_down_rx     [SIDES] = '{0, 0};
  int            n_lanes_rx    [SIDES] = '{0, 0};
  int            n_capture     [SIDES] = '{0, 0};
  int            n_failed      [SIDES] = '{0, 0};
  bit            saw_retrain_st[SIDES] = '{0, 0};
  bit            prev_active   [SIDES] = '{0, 0};
  longint        fall_cycle    [SIDES] = '{0, 0};
  logic   [ 3:0] prev_state    [SIDES] = '{4'd0, 4'd0};
  longint        state_since   [SIDES] = '{0, 0};
  int            min_retry_wait[SIDES] = '{1 << 30, 1 << 30};
  longint        detect_dwell  [SIDES] = '{0, 0};
  logic   [17:0] last_mask_rx  [SIDES];
  bit            last_kept_rx  [SIDES];
  longint        test_start_at [SIDES] = '{-1, -1};
  longint        test_done_at  [SIDES] = '{-1, -1};

  // flops hold arbitrary values until the first edge in reset
  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n) continue;
      if (hop_clear[s]) n_clear[s]++;
      if (link_down[s]) n_down[s]++;
      if (fatal[s]) n_fatal[s]++;
      if (retrain_start[s]) n_retrain[s]++;
      if (lane_loss[s]) n_lane_loss[s]++;
      if (lanes_capture[s]) n_capture[s]++;
      // a result taken less than a window after the latest start is not its own
      if (test_start[s]) test_start_at[s] = cycle;
      if (test_done[s]) test_done_at[s] = cycle;
      if (lanes_capture[s] && cycle - test_start_at[s] < longint'(TEST_CYCLES))
        fail($sformatf("side %0d took a lane test result %0d cycles after its start", s,
                       cycle - test_start_at[s]));
      if (state[s] == ST_RETRAIN) saw_retrain_st[s] = 1'b1;
      if (active[s] && !prev_active[s]) n_up[s]++;
      if (!active[s] && prev_active[s]) fall_cycle[s] = cycle;
      prev_active[s] = active[s];

      if (state[s] != prev_state[s]) begin
        if (prev_state[s] == ST_DOWN && state[s] == ST_DETECT && n_failed[s] > 0 &&
            cycle - state_since[s] < longint'(min_retry_wait[s]))
          min_retry_wait[s] = int'(cycle - state_since[s]);
        if (prev_state[s] == ST_DETECT) detect_dwell[s] = cycle - state_since[s];
        if (state[s] == ST_DOWN && prev_state[s] != ST_DOWN) n_failed[s]++;
        prev_state[s]  = state[s];
        state_since[s] = cycle;
      end

      if (sb_trn_valid[s] && sb_trn_msg[s][3:0] != 4'h5)
        fail($sformatf("side %0d: trn client got opcode %0d", s, sb_trn_msg[s][3:0]));
      if (sb_trn_valid[s] && sb_trn_msg[s][3:0] == 4'h5) begin
        // body bits a kind does not define are zero
        case (sb_trn_msg[s][7:4])
          4'd0: begin
            if (sb_trn_msg[s][51:10] != 0) fail("DETECT with stray body bits");
            if (!sb_trn_msg[s][9]) fail($sformatf("side %0d: DETECT without NULL_OK", 1 - s));
          end
          4'd1:
          if (sb_trn_msg[s][51:27] != 0 || sb_trn_msg[s][8]) fail("LANES with stray body bits");
          4'd2, 4'd3: if (sb_trn_msg[s][51:8] != 0) fail("ALIGNED or DOWN with a body");
          default: fail($sformatf("side %0d: TRN kind %0d", s, sb_trn_msg[s][7:4]));
        endcase
        case (sb_trn_msg[s][7:4])
          4'd0: begin
            n_detect_rx[s]++;
            last_kept_rx[s] = sb_trn_msg[s][8];
          end
          4'd1: begin
            last_mask_rx[s] = sb_trn_msg[s][26:9];
            n_lanes_rx[s]++;
          end
          4'd3: n_down_rx[s]++;
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------
  // expected maps, from the rule of the specification
  // ---------------------------------------------------------------------
  function automatic logic [17:0] good_mask(input int x);
    logic [17:0] mask = '0;
    for (int t = 0; t < LANES; t++) mask[t] = lane_usable(x, t) && !noisy[x][t];
    return mask;
  endfunction

  function automatic int expected_width();
    int count[SIDES];
    for (int x = 0; x < SIDES; x++) count[x] = $countones(good_mask(x));
    if (count[0] >= 16 && count[1] >= 16) return 16;
    if (count[0] >= 8 && count[1] >= 8) return 8;
    return 0;
  endfunction

  task automatic check_link(input string label);
    int width = expected_width();
    for (int x = 0; x < SIDES; x++) begin
      automatic int r = 1 - x;
      automatic logic [17:0] mask = good_mask(x);
      automatic logic [79:0] want_tx_map = '0;
      automatic logic [79:0] want_rx_map = '0;
      automatic logic [17:0] want_tx_lanes = '0;
      automatic logic [17:0] want_rx_lanes = '0;
      automatic int logical = 0;
      for (int t = 0; t < LANES; t++) begin
        if (mask[t]) want_rx_lanes[wire_to[x][t]] = 1'b1;
        if (mask[t] && logical < width) begin
          want_tx_map[logical*5+:5] = 5'(t);
          want_rx_map[logical*5+:5] = 5'(wire_to[x][t]);
          want_tx_lanes[t] = 1'b1;
          logical++;
        end
      end
      if (!active[x] || !kept[x])
        fail($sformatf("%s: side %0d not active with kept state", label, x));
      if (null_ok[x] !== !strip_null[x])
        fail($sformatf("%s: side %0d NULL_OK %0b with the neighbor sending %0b", label, x,
                       null_ok[x], !strip_null[x]));
      if (width8[x] !== (width == 8))
        fail($sformatf("%s: side %0d width8 %0b for width %0d", label, x, width8[x], width));
      if (last_mask_rx[x] !== mask)
        fail($sformatf(
             "%s: side %0d received lane mask %h, expected %h", label, x, last_mask_rx[x], mask));
      if (tx_map[x] !== want_tx_map)
        fail($sformatf("%s: side %0d tx map %h, expected %h", label, x, tx_map[x], want_tx_map));
      if (tx_lanes[x] !== want_tx_lanes)
        fail($sformatf("%s: side %0d tx lanes %h, expected %h", label, x, tx_lanes[x], want_tx_lanes
             ));
      if (rx_map[r] !== want_rx_map)
        fail($sformatf("%s: side %0d rx map %h, expected %h", label, r, rx_map[r], want_rx_map));
      if (rx_lanes[r] !== want_rx_lanes)
        fail($sformatf("%s: side %0d rx lanes %h, expected %h", label, r, rx_lanes[r], want_rx_lanes
             ));
    end
    $display("INFO %s: both sides active at width %0d, cycle %0d", label, width, cycle);
  endtask

  // ---------------------------------------------------------------------
  // scenario helpers
  // ---------------------------------------------------------------------
  task automatic wait_active(input string label, input int limit);
    int stable = 0;
    longint start = cycle;
    while (stable < 50) begin
      @(posedge clk);
      stable = (active[0] && active[1]) ? stable + 1 : 0;
      if (cycle - start > longint'(limit)) begin
        fail($sformatf(
             "%s: link not active after %0d cycles (states %0d %0d)",
             label,
             limit,
             state[0],
             state[1]
             ));
        return;
      end
    end
  endtask

  task automatic wait_down(input string label, input int side, input int limit);
    longint start = cycle;
    while (active[side]) begin
      @(posedge clk);
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("%s: side %0d did not leave ACTIVE", label, side));
        return;
      end
    end
  endtask

  task automatic pulse_retrain(input int side);
    force_retrain[side] <= 1'b1;
    @(posedge clk);
    force_retrain[side] <= 1'b0;
  endtask

  // a retrain started by one side, kept state on both ends
  task automatic expect_retrain(input string label, input int side, input int clears0,
                                input int clears1, input int retrains0, input int retrains1);
    wait_down(label, side, 20_000);
    wait_active(label, 100_000);
    if (fall_cycle[side] > fall_cycle[1-side])
      fail($sformatf("%s: side %0d left ACTIVE after the other side", label, side));
    if (n_clear[0] != clears0 || n_clear[1] != clears1)
      fail($sformatf("%s: hop clears %0d %0d", label, n_clear[0], n_clear[1]));
    if (n_retrain[0] <= retrains0 || n_retrain[1] <= retrains1)
      fail($sformatf("%s: retrain starts %0d %0d", label, n_retrain[0], n_retrain[1]));
    if (!saw_retrain_st[0] || !saw_retrain_st[1])
      fail($sformatf("%s: RETRAIN state not reported", label));
    if (last_kept_rx[0] !== 1'b1 || last_kept_rx[1] !== 1'b1)
      fail($sformatf("%s: DETECT sent without the kept flag", label));
    if (n_down[0] != 0 || n_down[1] != 0) fail($sformatf("%s: link down reported", label));
    saw_retrain_st = '{0, 0};
    check_link(label);
  endtask

  // both sides sleep, stay idle through the idle limit and a forced retrain,
  // then the chosen sides wake and both retrain with their state kept
  task automatic lowpower_round(input string label, input bit wake0, input bit wake1,
                                input int retrains);
    lp_sleep <= '{1'b1, 1'b1};
    @(posedge clk);
    lp_sleep <= '{1'b0, 1'b0};
    repeat (3) @(posedge clk);
    for (int x = 0; x < SIDES; x++) begin
      if (state[x] != 4'd7 || active[x] || tx_mode[x] != 2'd0 || tx_lanes[x] != '0)
        fail($sformatf("%s: side %0d state %0d mode %0d lanes %h in low power", label, x,
                       state[x], tx_mode[x], tx_lanes[x]));
    end
    pulse_retrain(0);
    repeat (6000) @(posedge clk);
    for (int x = 0; x < SIDES; x++)
    if (state[x] != 4'd7) fail($sformatf("%s: side %0d left low power by itself", label, x));
    lp_wake <= '{wake0, wake1};
    @(posedge clk);
    lp_wake <= '{1'b0, 1'b0};
    wait_active(label, 100_000);
    if (n_clear[0] != 1 || n_clear[1] != 1)
      fail($sformatf("%s: hop clears %0d %0d", label, n_clear[0], n_clear[1]));
    if (n_retrain[0] != retrains || n_retrain[1] != retrains)
      fail($sformatf("%s: retrain starts %0d %0d", label, n_retrain[0], n_retrain[1]));
    if (last_kept_rx[0] !== 1'b1 || last_kept_rx[1] !== 1'b1)
      fail($sformatf("%s: DETECT sent without the kept flag", label));
    if (n_down[0] != 0 || n_down[1] != 0) fail($sformatf("%s: link down reported", label));
    check_link(label);
  endtask

  task automatic wait_rx_mode(input int side, input logic [1:0] mode);
    while (rx_mode[side] != mode) @(posedge clk);
  endtask

  task automatic wait_aligned_sent(input int side);
    while (!(trn_sb_valid[side] && trn_sb_msg[side][7:0] == 8'h25)) @(posedge clk);
  endtask

  task automatic rx_reset_pulse(input int side, input int length);
    rx_reset[side] <= 1'b1;
    repeat (length) @(posedge clk);
    rx_reset[side] <= 1'b0;
  endtask

  // Every lane test result a side takes goes to the neighbor in TRN_LANES,
  // and a window cut short is never taken.
  task automatic check_captures(input string label);
    for (int s = 0; s < SIDES; s++) begin
      if (n_capture[s] != n_lanes_rx[1-s])
        fail($sformatf("%s: side %0d took %0d lane test results and sent %0d TRN_LANES", label, s,
                       n_capture[s], n_lanes_rx[1-s]));
    end
  endtask

  // back from a receive reset in training within the limit, with the given
  // retrain counts, and no retrain left over from the reset afterwards
  task automatic expect_back(input string label, input int retrains0, input int retrains1);
    wait_active(label, 20_000);
    repeat (3000) @(posedge clk);
    if (!active[0] || !active[1]) fail($sformatf("%s: link dropped after coming back", label));
    if (n_retrain[0] != retrains0 || n_retrain[1] != retrains1)
      fail($sformatf("%s: retrain starts %0d %0d, expected %0d %0d", label, n_retrain[0],
                     n_retrain[1], retrains0, retrains1));
    if (n_down[0] != 0 || n_down[1] != 0 || n_fatal[0] != 0 || n_fatal[1] != 0)
      fail($sformatf("%s: link down reported", label));
    check_link(label);
    check_captures(label);
  endtask

  function automatic void shuffle(ref int order[LANES]);
    for (int i = LANES - 1; i > 0; i--) begin
      automatic int j = int'(rand_below(i + 1));
      automatic int keep = order[i];
      order[i] = order[j];
      order[j] = keep;
    end
  endfunction

  // ---------------------------------------------------------------------
  // scenarios
  // ---------------------------------------------------------------------
  initial begin
    int order[LANES];

    for (int x = 0; x < SIDES; x++) begin
      enable[x] = 1'b1;
      force_retrain[x] = 1'b0;
      err_limit[x] = 8'd8;
      retrain_limit[x] = 4'd4;
      idle_limit[x] = 16'd4096;
      lp_sleep[x] = 1'b0;
      lp_wake[x] = 1'b0;
      err_event[x] = 3'd0;
      for (int t = 0; t < LANES; t++) begin
        wire_to[x][t] = t;
        dead[x][t] = 0;
        noisy[x][t] = 0;
        undetected[x][t] = 0;
      end
    end

    case (scen)
      "straight", "retrain", "triggers", "fresh", "limit", "timeout", "lowpower", "rx_reset",
          "lane_abort", "lane_restart":
      ;
      "null_ok": strip_null[1] = 1;
      "spares": begin
        dead[0][3]  = 1;
        dead[0][12] = 1;
        noisy[1][7] = 1;
      end
      "reversal": begin
        for (int x = 0; x < SIDES; x++) for (int t = 0; t < LANES; t++) wire_to[x][t] = 17 - t;
        dead[1][0] = 1;
      end
      "perm": begin
        for (int x = 0; x < SIDES; x++) begin
          for (int t = 0; t < LANES; t++) order[t] = t;
          shuffle(order);
          for (int t = 0; t < LANES; t++) wire_to[x][t] = order[t];
          for (int i = 0; i < int'(rand_below(2)) + 1; i++) begin
            if (rand_below(2) == 0) dead[x][rand_below(LANES)] = 1;
            else noisy[x][rand_below(LANES)] = 1;
          end
        end
      end
      "width8": begin
        for (int t = 0; t < LANES; t++) order[t] = t;
        shuffle(order);
        for (int i = 0; i < 3; i++) dead[0][order[i]] = 1;
        for (int t = 0; t < LANES; t++) wire_to[1][t] = 17 - t;
        noisy[1][int'(rand_below(LANES))] = 1;
      end
      "fewlanes": begin
        for (int t = 0; t < LANES; t++) order[t] = t;
        shuffle(order);
        for (int i = 0; i < 11; i++) dead[0][order[i]] = 1;
      end
      default: $fatal(1, "FAIL tb_trn: unknown scenario %s", scen);
    endcase
    if (scen == "limit") begin
      retrain_limit = '{4'd2, 4'd2};
      progress_on   = 1'b0;
    end
    if (scen == "timeout") enable[1] = 1'b0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    trn_rst_n <= '{1'b1, 1'b1};

    case (scen)
      "fewlanes": begin
        // fewer than 8 good lanes: both ends fail at the width step and retry
        while (n_failed[0] < 2 || n_failed[1] < 2) @(posedge clk);
        if (n_up[0] != 0 || n_up[1] != 0) fail("fewlanes: link came up with 7 lanes");
        for (int t = 0; t < LANES; t++) dead[0][t] = 0;
        wait_active("fewlanes repaired", 200_000);
        check_link("fewlanes repaired");
        for (int x = 0; x < SIDES; x++)
        if (min_retry_wait[x] < DOWN_WAIT || min_retry_wait[x] > STEP_TIMEOUT)
          fail($sformatf("fewlanes: side %0d retried after %0d cycles in DOWN", x, min_retry_wait[x]
               ));
      end

      "timeout": begin
        // a neighbor that never answers: DETECT times out, DOWN waits, DETECT again
        while (n_failed[0] < 1 || state[0] != ST_DETECT) @(posedge clk);
        @(posedge clk);
        if (detect_dwell[0] < longint'(STEP_TIMEOUT) || detect_dwell[0] > longint'(STEP_TIMEOUT) + 8)
          fail($sformatf("timeout: DETECT left after %0d cycles", detect_dwell[0]));
        if (min_retry_wait[0] < DOWN_WAIT)
          fail($sformatf("timeout: retried after %0d cycles in DOWN", min_retry_wait[0]));
        repeat (int'(rand_below(30_000)) + 1000) @(posedge clk);
        enable[1] = 1'b1;
        wait_active("timeout", 300_000);
        check_link("timeout");
      end

      default: begin
        wait_active(scen, 100_000);
        check_link(scen);
        if (n_clear[0] != 1 || n_clear[1] != 1)
          fail($sformatf("%s: %0d and %0d hop clears at link-up", scen, n_clear[0], n_clear[1]));
        if (n_down[0] != 0 || n_down[1] != 0 || n_fatal[0] != 0 || n_fatal[1] != 0)
          fail($sformatf("%s: link down at a fresh link-up", scen));
        if (n_retrain[0] != 0 || n_retrain[1] != 0)
          fail($sformatf("%s: retrain counted at a fresh link-up", scen));
        repeat (2000) @(posedge clk);
        if (!active[0] || !active[1]) fail($sformatf("%s: link dropped while idle", scen));
      end
    endcase

    case (scen)
      "retrain": begin
        pulse_retrain(0);
        expect_retrain("forced retrain A", 0, 1, 1, 0, 0);
        repeat (500) @(posedge clk);
        pulse_retrain(1);
        expect_retrain("forced retrain B", 1, 1, 1, 1, 1);
      end

      "triggers": begin
        // error limit on A
        progress_on = 1'b0;
        @(posedge clk);
        for (int i = 0; i < 3; i++) begin
          err_event[0] <= 3'b111;
          @(posedge clk);
        end
        err_event[0] <= 3'b000;
        expect_retrain("error limit A", 0, 1, 1, 0, 0);
        progress_on = 1'b1;
        repeat (1000) @(posedge clk);

        // errors below the limit, then progress: no retrain
        err_event[1] <= 3'b101;
        repeat (3) @(posedge clk);
        err_event[1] <= 3'b000;
        repeat (3000) @(posedge clk);
        err_event[1] <= 3'b001;
        repeat (3) @(posedge clk);
        err_event[1] <= 3'b000;
        repeat (2000) @(posedge clk);
        if (n_retrain[0] != 1 || n_retrain[1] != 1)
          fail("errors spread over progress caused a retrain");

        // idle limit on B
        idle_limit[1] = 16'd64;
        stop_flits[1] = 1'b1;
        wait_down("idle limit B", 1, 2000);
        stop_flits[1] = 1'b0;
        expect_retrain("idle limit B", 1, 1, 1, 1, 1);
        repeat (1000) @(posedge clk);

        if (n_lane_loss[0] != 0 || n_lane_loss[1] != 0)
          fail("lane loss reported for an error or idle retrain");

        // detect lost on a receive lane A uses, the link moves to a spare
        undetected[0][int'(rx_map[0][5*5+:5])] = 1'b1;
        expect_retrain("detect loss A", 0, 1, 1, 2, 2);
        if (n_lane_loss[0] != 1 || n_lane_loss[1] != 0)
          fail($sformatf("detect loss A: lane loss reported %0d %0d", n_lane_loss[0], n_lane_loss[1]));
        repeat (1000) @(posedge clk);

        // receive alignment lost on B
        force_align_lost[1] <= 1'b1;
        @(posedge clk);
        force_align_lost[1] <= 1'b0;
        expect_retrain("alignment lost B", 1, 1, 1, 3, 3);
        if (n_lane_loss[0] != 1 || n_lane_loss[1] != 1)
          fail($sformatf("alignment lost B: lane loss reported %0d %0d", n_lane_loss[0],
                         n_lane_loss[1]));
      end

      "fresh": begin
        // B loses its state: both ends clear, A reports the link down. B now
        // sends NULL_OK = 0, and its own copy starts at 0 after its reset.
        strip_null[0] = 1;
        trn_rst_n[1] <= 1'b0;
        repeat (10) @(posedge clk);
        if (null_ok[1] !== 1'b0) fail("fresh B: NULL_OK not 0 in reset");
        trn_rst_n[1] <= 1'b1;
        wait_down("fresh B", 0, 20_000);
        wait_active("fresh B", 100_000);
        check_link("fresh B");
        if (last_kept_rx[0] !== 1'b0) fail("fresh B: B sent DETECT with the kept flag");
        if (n_clear[0] != 2 || n_clear[1] != 2)
          fail($sformatf("fresh B: hop clears %0d %0d", n_clear[0], n_clear[1]));
        if (n_down[0] != 1 || n_down[1] != 0)
          fail($sformatf("fresh B: link down reports %0d %0d", n_down[0], n_down[1]));
        if (n_fatal[0] != 0 || n_fatal[1] != 0) fail("fresh B: fatal reported");
      end

      "limit": begin
        // RETRAIN_LIMIT = 2 and no progress: the third trigger takes the hop down
        for (int i = 0; i < 2; i++) begin
          pulse_retrain(0);
          wait_down("limit", 0, 20_000);
          wait_active("limit", 100_000);
        end
        if (n_retrain[0] != 2 || n_down[0] != 0) fail("limit: retrains before the limit");
        pulse_retrain(0);
        wait_down("limit", 0, 20_000);
        while (n_down[1] == 0 && cycle < cycle_limit) @(posedge clk);
        if (n_fatal[0] != 1 || n_down[0] != 1)
          fail($sformatf("limit: A fatal %0d link down %0d", n_fatal[0], n_down[0]));
        if (n_fatal[1] != 0 || n_down[1] != 1 || n_down_rx[1] != 1)
          fail($sformatf(
               "limit: B fatal %0d link down %0d TRN_DOWN %0d", n_fatal[1], n_down[1], n_down_rx[1]
               ));
        if (kept[0] || kept[1]) fail("limit: kept state survived link down");
        if (null_ok[0] || null_ok[1])
          fail($sformatf("limit: NULL_OK %0b %0b after link down", null_ok[0], null_ok[1]));
        // both come back without kept state and clear once more at DETECT
        wait_active("limit recovery", 100_000);
        check_link("limit recovery");
        if (n_clear[0] != 3 || n_clear[1] != 3)
          fail($sformatf("limit: hop clears %0d %0d", n_clear[0], n_clear[1]));
        if (n_retrain[0] != 2 || n_retrain[1] != 2)
          fail($sformatf("limit: retrain starts %0d %0d", n_retrain[0], n_retrain[1]));
        if (n_down[0] != 1 || n_down[1] != 1) fail("limit: link down reported again");
      end

      "null_ok": begin
        // every TRN_DETECT sets NULL_OK again, here at a retrain with state kept
        strip_null = '{1, 0};
        pulse_retrain(0);
        expect_retrain("null_ok swapped", 0, 1, 1, 0, 0);
        // clearing x_EN keeps the hop state and NULL_OK, and the retrain
        // that follows takes it from the new TRN_DETECT
        enable[1] = 1'b0;
        repeat (200) @(posedge clk);
        if (null_ok[0] !== 1'b0 || null_ok[1] !== 1'b1)
          fail($sformatf("null_ok: %0b %0b while B is disabled", null_ok[0], null_ok[1]));
        strip_null = '{0, 1};
        enable[1] = 1'b1;
        expect_retrain("null_ok enable", 1, 1, 1, 1, 1);
      end

      "rx_reset": begin
        // A retrain started by A, and a receive reset of B in each training
        // step. Before B's TRN_ALIGNED the step picks up again, after it
        // either B's front end catches A's SDS or B retrains once more.
        automatic int retrains = 0;
        for (int round = 0; round < 4; round++) begin
          automatic string label = $sformatf("rx reset in the lane test %0d", round);
          pulse_retrain(0);
          retrains++;
          wait_down(label, 1, 20_000);
          wait_rx_mode(1, 2'd1);
          if (round < 2) begin
            repeat (int'(rand_below(200))) @(posedge clk);
          end else begin
            while (!(test_left[1] > 0 && test_left[1] <= TEST_CYCLES - 600 - int'(rand_below(40))))
              @(posedge clk);
          end
          rx_reset_pulse(1, 1 + int'(rand_below(60)));
          expect_back(label, retrains, retrains);
        end

        for (int round = 0; round < 3; round++) begin
          automatic string label = $sformatf("rx reset in CONFIG %0d", round);
          pulse_retrain(0);
          retrains++;
          wait_down(label, 1, 20_000);
          wait_rx_mode(1, 2'd1);
          wait_rx_mode(1, 2'd2);
          repeat (int'(rand_below(40))) @(posedge clk);
          rx_reset_pulse(1, 1 + int'(rand_below(60)));
          expect_back(label, retrains, retrains);
        end

        // B's TRN_ALIGNED is due about 61 cycles after its receive mode turns
        // to data, so short pulses around then also land in CF_SEND
        for (int round = 0; round < 5; round++) begin
          automatic string label = $sformatf("rx reset as TRN_ALIGNED is due %0d", round);
          pulse_retrain(0);
          retrains++;
          wait_down(label, 1, 20_000);
          wait_rx_mode(1, 2'd1);
          wait_rx_mode(1, 2'd2);
          repeat (58 + round) @(posedge clk);
          rx_reset_pulse(1, 1 + int'(rand_below(2)));
          expect_back(label, retrains, retrains);
        end

        for (int round = 0; round < 3; round++) begin
          automatic string label = $sformatf("rx reset in ALIGN, SDS caught %0d", round);
          pulse_retrain(0);
          retrains++;
          wait_down(label, 1, 20_000);
          wait_aligned_sent(1);
          repeat (int'(rand_below(100))) @(posedge clk);
          rx_reset_pulse(1, 1 + int'(rand_below(60)));
          expect_back(label, retrains, retrains);
        end

        for (int round = 0; round < 3; round++) begin
          automatic string label = $sformatf("rx reset at A's SDS %0d", round);
          pulse_retrain(0);
          retrains++;
          wait_down(label, 1, 20_000);
          while (!(tx_mode[0] == 2'd2 && ftx_time[0] >= SDS_CYCLES - 4)) @(posedge clk);
          rx_reset_pulse(1, 8 + int'(rand_below(53)));
          retrains++;
          expect_back(label, retrains, retrains);
        end

        for (int round = 0; round < 2; round++) begin
          automatic string label = $sformatf("rx reset from ALIGN past A's SDS %0d", round);
          pulse_retrain(0);
          retrains++;
          wait_down(label, 1, 20_000);
          wait_aligned_sent(1);
          repeat (int'(rand_below(50))) @(posedge clk);
          rx_reset[1] <= 1'b1;
          while (!(tx_mode[0] == 2'd2 && ftx_time[0] > SDS_CYCLES + 2)) @(posedge clk);
          repeat (int'(rand_below(20))) @(posedge clk);
          rx_reset[1] <= 1'b0;
          retrains++;
          expect_back(label, retrains, retrains);
        end
      end

      "lane_abort": begin
        // B is disabled during its lane test and enabled again. Its window
        // ends while it is down and must not be taken, and A comes back
        // after its step timeout.
        for (int round = 0; round < 2; round++) begin
          automatic string label = $sformatf("lane test cut short %0d", round);
          pulse_retrain(0);
          wait_down(label, 1, 20_000);
          wait_rx_mode(1, 2'd1);
          repeat (int'(rand_below(1300))) @(posedge clk);
          enable[1] = 1'b0;
          repeat (20 + int'(rand_below(1981))) @(posedge clk);
          enable[1] = 1'b1;
          wait_active(label, 150_000);
          check_link(label);
          check_captures(label);
          if (n_down[0] != 0 || n_down[1] != 0) fail($sformatf("%s: link down reported", label));
          // progress clears the retrain counts before the next round
          repeat (2000) @(posedge clk);
        end
      end

      "lane_restart": begin
        // B is disabled during its lane test, and A restarts its training at
        // once, so its TRN_DETECT is held by B and B goes straight on to
        // LANE_TEST when enabled again. The time A's training sets reach B's
        // lanes is moved each round so that B's new start falls in the cycle
        // in which the done of its cut window is out (even rounds), or one
        // cycle before or after it, and B must still take only the result of
        // its new window.
        automatic int lit_after = TEST_CYCLES - LOCK_CYCLES;
        automatic int hits = 0;
        for (int round = 0; round < 8; round++) begin
          automatic string label = $sformatf("lane test restarted %0d", round);
          automatic longint cut_start;
          automatic int off;
          automatic int captures0 = n_capture[0];
          automatic int captures1 = n_capture[1];
          pulse_retrain(0);
          wait_down(label, 1, 20_000);
          while (!test_start[1]) @(posedge clk);
          cut_start = cycle;
          lit_from[1] = cut_start + longint'(lit_after);
          repeat (200 + int'(rand_below(100))) @(posedge clk);
          enable = '{1'b0, 1'b0};
          @(posedge clk);
          enable[0] = 1'b1;
          repeat (100) @(posedge clk);
          enable[1] = 1'b1;
          while (test_start_at[1] <= cut_start) begin
            @(posedge clk);
            if (cycle > cut_start + 4 * longint'(TEST_CYCLES)) begin
              fail($sformatf("%s: no new start", label));
              break;
            end
          end
          @(posedge clk);
          lit_from[1] = 0;
          // cycles from the new start to the done of the cut window
          if (done_at_start[1]) off = 0;
          else if (left_at_start[1] > 0) off = left_at_start[1];
          else off = -int'(test_start_at[1] - test_done_at[1]);
          $display("INFO %s: new start %0d cycles after the cut one, its done %0d cycles later",
                   label, test_start_at[1] - cut_start, off);
          if (off == 0) hits++;
          lit_after += off - ((round % 2 == 1) ? 0 : (round % 4 == 0) ? 1 : -1);
          wait_active(label, 150_000);
          check_link(label);
          check_captures(label);
          if (n_capture[0] != captures0 + 1 || n_capture[1] != captures1 + 1)
            fail($sformatf("%s: %0d and %0d lane test results taken", label,
                           n_capture[0] - captures0, n_capture[1] - captures1));
          if (n_down[0] != 0 || n_down[1] != 0) fail($sformatf("%s: link down reported", label));
          // progress clears the retrain counts before the next round
          repeat (2000) @(posedge clk);
        end
        if (hits == 0) fail("lane_restart: no new start in the cycle of the cut window's done");
        $display("INFO lane_restart: %0d of 8 rounds with the start in that cycle", hits);
      end

      "lowpower": begin
        // a wake of one side only: the other follows on its TRN_DETECT
        lowpower_round("wake A", 1'b1, 1'b0, 1);
        repeat (1000) @(posedge clk);
        lowpower_round("wake both", 1'b1, 1'b1, 2);
        repeat (1000) @(posedge clk);
        lowpower_round("wake B", 1'b0, 1'b1, 3);
      end

      default: ;
    endcase

    if (errors == 0) begin
      $display("PASS tb_trn %s seed %0d at cycle %0d", scen, seed, cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_trn %s: %0d errors", scen, errors);
    end
  end

endmodule
