// Receive front end of one port. Each physical lane is bit aligned to the
// training sets on its own, the mapped lanes are then deskewed and remapped
// in one stage, and in data mode the logical lanes are checked for
// SDS and skip sets, descrambled and packed into tagged beats for mrt_rxeb.
// Pipeline: input register, aligned word, deskew and remap, descramble, beat
// write. Configuration and status cross to clk in mrt_rxln_cross.
module mrt_rxln (
    clk,
    rst_n,
    rx_clk,
    rx_rst_n,
    rxln_rx_data,
    trn_rx_mode,
    trn_rx_width8,
    trn_rx_map,
    trn_rx_test_start,
    rxln_lane_locked,
    rxln_lane_id,
    rxln_test_done,
    rxln_lane_good,
    rxln_lane_errors,
    rxln_deskewed,
    rxln_active,
    rxln_align_lost,
    rxln_rx_reset,
    rxeb_wr_valid,
    rxeb_wr_tag,
    rxeb_wr_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, only some used here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MAP_W = MRT_LANES * MRT_LANE_IDX_W;
  localparam HALF_LANES = MRT_LANES / 2;
  localparam HALF_W = HALF_LANES * MRT_LANE_W;
  localparam LFSR_ALL_W = MRT_LANES * MRT_LFSR_W;
  localparam [LFSR_ALL_W-1:0] LFSR_LOWER = {{(LFSR_ALL_W / 2) {1'b0}}, {(LFSR_ALL_W / 2) {1'b1}}};
  localparam ID_ALL_W = MRT_PHYS_LANES * MRT_LANE_IDX_W;
  localparam ERR_W = 11;
  localparam ERR_ALL_W = MRT_PHYS_LANES * ERR_W;
  localparam TS_IDX_W = 3;
  localparam DELAY_W = 2;
  localparam TAPS = 4;
  localparam [TS_IDX_W-1:0] SIGN_FLIP = 3'b100;
  localparam COUNT_W = 5;
  localparam [ERR_W-1:0] ERR_GOOD_MAX = 11'd2;
  localparam WINDOW_W = 11;
  localparam [WINDOW_W-1:0] WINDOW_WORDS = 11'd1024;
  localparam CHECK_W = 5;
  localparam [CHECK_W-1:0] CHECK_SETTLE = 5'd3;
  localparam [CHECK_W-1:0] CHECK_GIVE_UP = 5'd20;
  localparam [CHECK_W-1:0] CHECK_MAX = {CHECK_W{1'b1}};
  localparam QUIET_W = 14;
  localparam [QUIET_W-1:0] QUIET_LAST = {QUIET_W{1'b1}};

  localparam [MRT_LANE_MODE_W-1:0] MODE_OFF = 2'd0;
  localparam [MRT_LANE_MODE_W-1:0] MODE_DATA = 2'd2;

  localparam DS_W = 4;
  localparam [DS_W-1:0] DS_OFF = 4'd0;
  localparam [DS_W-1:0] DS_WAIT = 4'd1;
  localparam [DS_W-1:0] DS_SAMPLE = 4'd2;
  localparam [DS_W-1:0] DS_DIFF = 4'd3;
  localparam [DS_W-1:0] DS_MIN = 4'd4;
  localparam [DS_W-1:0] DS_SET = 4'd5;
  localparam [DS_W-1:0] DS_CHECK = 4'd6;
  localparam [DS_W-1:0] DS_SDS = 4'd7;
  localparam [DS_W-1:0] DS_SDS_TAIL = 4'd8;
  localparam [DS_W-1:0] DS_ACTIVE = 4'd9;

  input wire clk;
  input wire rst_n;
  input wire rx_clk;
  input wire rx_rst_n;
  input wire [MRT_PHY_W-1:0] rxln_rx_data;
  input wire [MRT_LANE_MODE_W-1:0] trn_rx_mode;
  input wire trn_rx_width8;
  input wire [MAP_W-1:0] trn_rx_map;
  input wire trn_rx_test_start;
  output wire [MRT_PHYS_LANES-1:0] rxln_lane_locked;
  output wire [ID_ALL_W-1:0] rxln_lane_id;
  output wire rxln_test_done;
  output wire [MRT_PHYS_LANES-1:0] rxln_lane_good;
  output wire [ERR_ALL_W-1:0] rxln_lane_errors;
  output wire rxln_deskewed;
  output wire rxln_active;
  output wire rxln_align_lost;
  output wire rxln_rx_reset;
  output reg rxeb_wr_valid;
  output reg [MRT_TAG_W-1:0] rxeb_wr_tag;
  output reg [MRT_BEAT_W-1:0] rxeb_wr_data;

  function [MRT_LFSR_W+MRT_LANE_W-1:0] lfsr_word;
    input [MRT_LFSR_W-1:0] state;
    integer step;
    reg [MRT_LFSR_W-1:0] next;
    reg [MRT_LANE_W-1:0] keystream;
    begin
      next = state;
      for (step = 0; step < MRT_LANE_W; step = step + 1) begin
        keystream[step] = next[MRT_LFSR_W-1];
        next = {next[MRT_LFSR_W-2:0], next[MRT_LFSR_W-1] ^ next[MRT_LFSR_TAP]};
      end
      lfsr_word = {next, keystream};
    end
  endfunction

  // configuration from mrt_rxln_cross
  wire                       rxln_rx_rst_n;
  wire [MRT_LANE_MODE_W-1:0] rxln_mode_rx;
  wire                       rxln_width8_rx;
  wire [          MAP_W-1:0] rxln_map_rx;
  wire                       rxln_test_start_rx;
  wire                       rxln_start_tgl_rx;

  wire                       rxln_data_mode;
  wire [      MRT_LANES-1:0] rxln_used;
  wire [        COUNT_W-1:0] rxln_match_min;
  wire [        COUNT_W-1:0] rxln_match_all;

  assign rxln_data_mode = (rxln_mode_rx == MODE_DATA);
  assign rxln_used = rxln_width8_rx ? {{HALF_LANES{1'b0}}, {HALF_LANES{1'b1}}} : {MRT_LANES{1'b1}};
  assign rxln_match_min = rxln_width8_rx ? MRT_MATCH_MIN_8[COUNT_W-1:0] :
      MRT_MATCH_MIN_16[COUNT_W-1:0];
  assign rxln_match_all = rxln_width8_rx ? HALF_LANES[COUNT_W-1:0] : MRT_LANES[COUNT_W-1:0];

  // stage 0: input register
  reg [MRT_PHY_W-1:0] rxln_word_s0;

  always @(posedge rx_clk) begin
    rxln_word_s0 <= rxln_rx_data;
  end

  // lane test window
  // The window keeps the start toggle that opened it, and its done carries it
  // back, so that the clk side can drop the done of a window that a later
  // start has replaced. A start in the last word of a window ends it without
  // a result, because the error counts are already cleared for the new one.
  reg  [WINDOW_W-1:0] rxln_window_q;
  reg                 rxln_window_end_q;
  reg                 rxln_window_tag_q;
  wire                rxln_window_open;

  assign rxln_window_open = (rxln_window_q != {WINDOW_W{1'b0}});

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_window_q     <= {WINDOW_W{1'b0}};
      rxln_window_end_q <= 1'b0;
      rxln_window_tag_q <= 1'b0;
    end else begin
      rxln_window_end_q <= (rxln_window_q == {{(WINDOW_W - 1) {1'b0}}, 1'b1}) &&
          !rxln_test_start_rx;
      if (rxln_test_start_rx) begin
        rxln_window_q     <= WINDOW_WORDS;
        rxln_window_tag_q <= rxln_start_tgl_rx;
      end else if (rxln_window_open) begin
        rxln_window_q <= rxln_window_q - 1'b1;
      end
    end
  end

  // stage 1: per-lane alignment, then the deskew taps
  wire [              MRT_PHY_W-1:0] rxln_word_s1;
  wire [         MRT_PHYS_LANES-1:0] rxln_locked_rx;
  wire [MRT_PHYS_LANES*TS_IDX_W-1:0] rxln_ts_idx_rx;
  wire [               ID_ALL_W-1:0] rxln_id_rx;
  wire [         MRT_PHYS_LANES-1:0] rxln_id_valid_rx;
  wire [         MRT_PHYS_LANES-1:0] rxln_id_changed_rx;
  wire [              ERR_ALL_W-1:0] rxln_errors_rx;
  reg  [              MRT_PHY_W-1:0] rxln_tap1_s1;
  reg  [              MRT_PHY_W-1:0] rxln_tap2_s1;
  reg  [              MRT_PHY_W-1:0] rxln_tap3_s1;

  genvar phys;
  generate
    for (phys = 0; phys < MRT_PHYS_LANES; phys = phys + 1) begin : g_align
      mrt_rxln_align u_align (
          .rx_clk          (rx_clk),
          .rx_rst_n        (rxln_rx_rst_n),
          .align_clear     (rxln_mode_rx == MODE_OFF),
          .align_keep      (rxln_data_mode),
          .align_word_s0   (rxln_word_s0[MRT_LANE_W*phys+:MRT_LANE_W]),
          .align_test_start(rxln_test_start_rx),
          .align_test_count(rxln_window_open),
          .align_word_s1   (rxln_word_s1[MRT_LANE_W*phys+:MRT_LANE_W]),
          .align_locked    (rxln_locked_rx[phys]),
          .align_ts_idx    (rxln_ts_idx_rx[TS_IDX_W*phys+:TS_IDX_W]),
          .align_lane_id   (rxln_id_rx[MRT_LANE_IDX_W*phys+:MRT_LANE_IDX_W]),
          .align_id_valid  (rxln_id_valid_rx[phys]),
          .align_id_changed(rxln_id_changed_rx[phys]),
          .align_errors    (rxln_errors_rx[ERR_W*phys+:ERR_W])
      );
    end
  endgenerate

  always @(posedge rx_clk) begin
    rxln_tap1_s1 <= rxln_word_s1;
    rxln_tap2_s1 <= rxln_tap1_s1;
    rxln_tap3_s1 <= rxln_tap2_s1;
  end

  // lane test results
  reg     [MRT_PHYS_LANES-1:0] rxln_good_rx;
  reg     [     ERR_ALL_W-1:0] rxln_err_result_rx;
  reg                          rxln_done_tgl_rx;
  reg                          rxln_done_tag_rx;

  integer                      lane_index;

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_good_rx       <= {MRT_PHYS_LANES{1'b0}};
      rxln_err_result_rx <= {ERR_ALL_W{1'b0}};
      rxln_done_tgl_rx   <= 1'b0;
      rxln_done_tag_rx   <= 1'b0;
    end else if (rxln_window_end_q) begin
      rxln_err_result_rx <= rxln_errors_rx;
      rxln_done_tgl_rx   <= ~rxln_done_tgl_rx;
      rxln_done_tag_rx   <= rxln_window_tag_q;
      for (lane_index = 0; lane_index < MRT_PHYS_LANES; lane_index = lane_index + 1) begin
        rxln_good_rx[lane_index] <= rxln_locked_rx[lane_index] &&
            rxln_id_valid_rx[lane_index] && !rxln_id_changed_rx[lane_index] &&
            (rxln_errors_rx[ERR_W*lane_index+:ERR_W] <= ERR_GOOD_MAX);
      end
    end
  end

  // lane map, one hot per logical lane
  reg [MRT_LANES*MRT_PHYS_LANES-1:0] rxln_map_hot_q;

  genvar logical;
  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_map
      for (phys = 0; phys < MRT_PHYS_LANES; phys = phys + 1) begin : g_phys
        always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
          if (!rxln_rx_rst_n) begin
            rxln_map_hot_q[MRT_PHYS_LANES*logical+phys] <= 1'b0;
          end else begin
            rxln_map_hot_q[MRT_PHYS_LANES*logical+phys] <=
                (rxln_map_rx[MRT_LANE_IDX_W*logical+:MRT_LANE_IDX_W] == phys);
          end
        end
      end
    end
  endgenerate

  // logical view of the lock state and set position
  wire [MRT_LANES-1:0] rxln_log_locked;
  wire [MRT_LANES*TS_IDX_W-1:0] rxln_log_ts_idx;

  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_log
      reg [TS_IDX_W-1:0] rxln_idx;
      reg rxln_lock;
      integer source;
      always @(*) begin
        rxln_idx  = {TS_IDX_W{1'b0}};
        rxln_lock = 1'b0;
        for (source = 0; source < MRT_PHYS_LANES; source = source + 1) begin
          if (rxln_map_hot_q[MRT_PHYS_LANES*logical+source]) begin
            rxln_idx  = rxln_idx | rxln_ts_idx_rx[TS_IDX_W*source+:TS_IDX_W];
            rxln_lock = rxln_lock | rxln_locked_rx[source];
          end
        end
      end
      assign rxln_log_ts_idx[TS_IDX_W*logical+:TS_IDX_W] = rxln_idx;
      assign rxln_log_locked[logical] = rxln_lock;
    end
  endgenerate

  // deskew and data mode sequencer
  reg  [              DS_W-1:0] rxln_ds_q;
  reg  [              DS_W-1:0] rxln_ds_d;
  reg                           rxln_used_locked_q;
  reg  [MRT_LANES*TS_IDX_W-1:0] rxln_skew_q;
  reg  [          TS_IDX_W-1:0] rxln_skew_min_q;
  reg  [ MRT_LANES*DELAY_W-1:0] rxln_delay_q;
  reg  [ MRT_LANES*DELAY_W-1:0] rxln_delay_d;
  reg  [          TS_IDX_W-1:0] rxln_skew_min_d;
  reg                           rxln_delay_ok;
  reg  [           CHECK_W-1:0] rxln_check_q;
  wire [           COUNT_W-1:0] rxln_match_count;
  wire                          rxln_pattern_seen;
  wire                          rxln_marker_lane0;

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_used_locked_q <= 1'b0;
    end else begin
      rxln_used_locked_q <= &(rxln_log_locked | ~rxln_used);
    end
  end

  // Skew is taken from the set position of each lane relative to lane 0,
  // as a signed number of words, so the latest lane gets no delay.
  integer skew_lane;
  integer skew_value;
  reg [(1<<TS_IDX_W)-1:0] rxln_skew_present;
  reg [TS_IDX_W-1:0] rxln_delay_full;

  always @(*) begin
    rxln_skew_present = {(1 << TS_IDX_W) {1'b0}};
    for (skew_lane = 0; skew_lane < MRT_LANES; skew_lane = skew_lane + 1) begin
      if (rxln_used[skew_lane]) begin
        rxln_skew_present[rxln_skew_q[TS_IDX_W*skew_lane+:TS_IDX_W]] = 1'b1;
      end
    end
    // scan from +3 down to -4, so the last hit is the smallest skew
    rxln_skew_min_d = {TS_IDX_W{1'b0}};
    for (skew_value = 7; skew_value >= 0; skew_value = skew_value - 1) begin
      if (rxln_skew_present[skew_value[TS_IDX_W-1:0]^SIGN_FLIP]) begin
        rxln_skew_min_d = skew_value[TS_IDX_W-1:0] ^ SIGN_FLIP;
      end
    end

    rxln_delay_ok = 1'b1;
    rxln_delay_d  = {MRT_LANES * DELAY_W{1'b0}};
    for (skew_lane = 0; skew_lane < MRT_LANES; skew_lane = skew_lane + 1) begin
      rxln_delay_full = rxln_skew_q[TS_IDX_W*skew_lane+:TS_IDX_W] - rxln_skew_min_q;
      if (rxln_used[skew_lane]) begin
        rxln_delay_d[DELAY_W*skew_lane+:DELAY_W] = rxln_delay_full[DELAY_W-1:0];
        if (rxln_delay_full[TS_IDX_W-1]) begin
          rxln_delay_ok = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    rxln_ds_d = rxln_ds_q;
    case (rxln_ds_q)
      DS_OFF:      rxln_ds_d = DS_WAIT;
      DS_WAIT: begin
        if ((rxln_check_q >= CHECK_SETTLE) && rxln_used_locked_q) begin
          rxln_ds_d = DS_SAMPLE;
        end
      end
      DS_SAMPLE:   rxln_ds_d = DS_DIFF;
      DS_DIFF:     rxln_ds_d = DS_MIN;
      DS_MIN:      rxln_ds_d = DS_SET;
      DS_SET:      rxln_ds_d = rxln_delay_ok ? DS_CHECK : DS_WAIT;
      DS_CHECK: begin
        if ((rxln_check_q >= CHECK_SETTLE) && rxln_marker_lane0) begin
          rxln_ds_d = (rxln_match_count == rxln_match_all) ? DS_SDS : DS_WAIT;
        end else if (rxln_check_q == CHECK_GIVE_UP) begin
          rxln_ds_d = DS_WAIT;
        end
      end
      DS_SDS: begin
        if (rxln_pattern_seen) begin
          rxln_ds_d = rxln_width8_rx ? DS_SDS_TAIL : DS_ACTIVE;
        end
      end
      DS_SDS_TAIL: rxln_ds_d = DS_ACTIVE;
      DS_ACTIVE:   rxln_ds_d = DS_ACTIVE;
      default:     rxln_ds_d = DS_OFF;
    endcase
    if (!rxln_data_mode) begin
      rxln_ds_d = DS_OFF;
    end
  end

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_ds_q       <= DS_OFF;
      rxln_skew_q     <= {MRT_LANES * TS_IDX_W{1'b0}};
      rxln_skew_min_q <= {TS_IDX_W{1'b0}};
      rxln_delay_q    <= {MRT_LANES * DELAY_W{1'b0}};
      rxln_check_q    <= {CHECK_W{1'b0}};
    end else begin
      rxln_ds_q <= rxln_ds_d;
      if (rxln_ds_q == DS_SAMPLE) begin
        rxln_skew_q <= rxln_log_ts_idx;
      end
      if (rxln_ds_q == DS_DIFF) begin
        for (skew_lane = 0; skew_lane < MRT_LANES; skew_lane = skew_lane + 1) begin
          rxln_skew_q[TS_IDX_W*skew_lane+:TS_IDX_W] <=
              rxln_skew_q[TS_IDX_W*skew_lane+:TS_IDX_W] - rxln_skew_q[TS_IDX_W-1:0];
        end
      end
      if (rxln_ds_q == DS_MIN) begin
        rxln_skew_min_q <= rxln_skew_min_d;
      end
      if ((rxln_ds_q == DS_SET) && rxln_delay_ok) begin
        rxln_delay_q <= rxln_delay_d;
      end
      // settle and give-up timer of the waiting states
      if (rxln_ds_d != rxln_ds_q) begin
        rxln_check_q <= {CHECK_W{1'b0}};
      end else if (rxln_check_q != CHECK_MAX) begin
        rxln_check_q <= rxln_check_q + 1'b1;
      end
    end
  end

  // stage 2: deskew per physical lane, then remap
  // A logical lane's delay is applied on the physical lane it maps to, so each
  // lane picks one of 4 taps and the remap selects from 18 words instead of 72.
  reg [MRT_PHYS_LANES*TAPS-1:0] rxln_tap_hot_q;

  generate
    for (phys = 0; phys < MRT_PHYS_LANES; phys = phys + 1) begin : g_tap
      reg [DELAY_W-1:0] rxln_phys_delay;
      integer source;
      always @(*) begin
        rxln_phys_delay = {DELAY_W{1'b0}};
        for (source = 0; source < MRT_LANES; source = source + 1) begin
          if (rxln_used[source] && rxln_map_hot_q[MRT_PHYS_LANES*source+phys]) begin
            rxln_phys_delay = rxln_phys_delay | rxln_delay_q[DELAY_W*source+:DELAY_W];
          end
        end
      end
      always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
        if (!rxln_rx_rst_n) begin
          rxln_tap_hot_q[TAPS*phys+:TAPS] <= {TAPS{1'b0}};
        end else begin
          rxln_tap_hot_q[TAPS*phys+:TAPS] <= {{(TAPS - 1) {1'b0}}, 1'b1} << rxln_phys_delay;
        end
      end
    end
  endgenerate

  wire [MRT_PHY_W-1:0] rxln_lane_deskewed;

  generate
    for (phys = 0; phys < MRT_PHYS_LANES; phys = phys + 1) begin : g_deskew
      wire [TAPS-1:0] rxln_tap = rxln_tap_hot_q[TAPS*phys+:TAPS];
      assign rxln_lane_deskewed[MRT_LANE_W*phys+:MRT_LANE_W] =
          ({MRT_LANE_W{rxln_tap[0]}} & rxln_word_s1[MRT_LANE_W*phys+:MRT_LANE_W]) |
          ({MRT_LANE_W{rxln_tap[1]}} & rxln_tap1_s1[MRT_LANE_W*phys+:MRT_LANE_W]) |
          ({MRT_LANE_W{rxln_tap[2]}} & rxln_tap2_s1[MRT_LANE_W*phys+:MRT_LANE_W]) |
          ({MRT_LANE_W{rxln_tap[3]}} & rxln_tap3_s1[MRT_LANE_W*phys+:MRT_LANE_W]);
    end
  endgenerate

  reg [MRT_BEAT_W-1:0] rxln_word_s2;

  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_remap
      reg [MRT_LANE_W-1:0] rxln_selected;
      integer source;
      always @(*) begin
        rxln_selected = {MRT_LANE_W{1'b0}};
        for (source = 0; source < MRT_PHYS_LANES; source = source + 1) begin
          rxln_selected = rxln_selected |
              ({MRT_LANE_W{rxln_map_hot_q[MRT_PHYS_LANES*logical+source]}} &
               rxln_lane_deskewed[MRT_LANE_W*source+:MRT_LANE_W]);
        end
      end
      always @(posedge rx_clk) begin
        rxln_word_s2[MRT_LANE_W*logical+:MRT_LANE_W] <= rxln_selected;
      end
    end
  endgenerate

  // stage 3: pattern match, descramble and tag
  reg  [MRT_LANE_W-1:0] rxln_pattern;
  wire [ MRT_LANES-1:0] rxln_match;

  always @(*) begin
    case (rxln_ds_q)
      DS_CHECK: rxln_pattern = MRT_TS_MARKER;
      DS_SDS:   rxln_pattern = MRT_SDS_WORD;
      default:  rxln_pattern = MRT_SKIP_WORD;
    endcase
  end

  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_match
      assign rxln_match[logical] = rxln_used[logical] &&
          (rxln_word_s2[MRT_LANE_W*logical+:MRT_LANE_W] == rxln_pattern);
    end
  endgenerate

  reg [COUNT_W-1:0] rxln_popcount;
  integer match_lane;

  always @(*) begin
    rxln_popcount = {COUNT_W{1'b0}};
    for (match_lane = 0; match_lane < MRT_LANES; match_lane = match_lane + 1) begin
      rxln_popcount = rxln_popcount + {{(COUNT_W - 1) {1'b0}}, rxln_match[match_lane]};
    end
  end

  assign rxln_match_count  = rxln_popcount;
  assign rxln_pattern_seen = (rxln_popcount >= rxln_match_min);
  assign rxln_marker_lane0 = rxln_match[0];

  reg                       rxln_half_q;
  reg                       rxln_skip_half_q;
  reg  [MRT_BEAT_IDX_W-1:0] rxln_beat_idx_q;
  reg  [    LFSR_ALL_W-1:0] rxln_lfsr_q;
  wire [    LFSR_ALL_W-1:0] rxln_lfsr_next;
  wire [    MRT_BEAT_W-1:0] rxln_keystream;
  wire                      rxln_active_rx;
  wire                      rxln_second_half;
  wire                      rxln_skip_now;
  wire                      rxln_beat_done;

  assign rxln_active_rx = (rxln_ds_q == DS_ACTIVE);
  assign rxln_second_half = rxln_width8_rx && rxln_half_q;
  assign rxln_skip_now    = rxln_second_half ? rxln_skip_half_q :
      ((rxln_beat_idx_q == 2'd0) && rxln_pattern_seen);
  assign rxln_beat_done = !rxln_width8_rx || rxln_half_q;

  generate
    for (logical = 0; logical < MRT_LANES; logical = logical + 1) begin : g_lfsr
      assign {rxln_lfsr_next[MRT_LFSR_W*logical+:MRT_LFSR_W],
              rxln_keystream[MRT_LANE_W*logical+:MRT_LANE_W]} =
          lfsr_word(
          rxln_lfsr_q[MRT_LFSR_W*logical+:MRT_LFSR_W]
      );
    end
  endgenerate

  // LFSRs that step in this word time
  reg [LFSR_ALL_W-1:0] rxln_lfsr_step;

  always @(*) begin
    if (!rxln_width8_rx) begin
      rxln_lfsr_step = {LFSR_ALL_W{1'b1}};
    end else if (rxln_half_q) begin
      rxln_lfsr_step = ~LFSR_LOWER;
    end else begin
      rxln_lfsr_step = LFSR_LOWER;
    end
  end

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_lfsr_q      <= MRT_LFSR_SEEDS;
      rxln_half_q      <= 1'b0;
      rxln_skip_half_q <= 1'b0;
      rxln_beat_idx_q  <= 2'd0;
    end else if ((rxln_ds_q == DS_SDS) && rxln_pattern_seen) begin
      rxln_lfsr_q      <= MRT_LFSR_SEEDS;
      rxln_half_q      <= 1'b0;
      rxln_skip_half_q <= 1'b0;
      rxln_beat_idx_q  <= 2'd0;
    end else if (rxln_active_rx) begin
      rxln_half_q <= rxln_width8_rx && !rxln_half_q;
      if (!rxln_second_half) begin
        rxln_skip_half_q <= rxln_skip_now;
      end
      if (!rxln_skip_now) begin
        rxln_lfsr_q <= (rxln_lfsr_next & rxln_lfsr_step) | (rxln_lfsr_q & ~rxln_lfsr_step);
        if (rxln_beat_done) begin
          rxln_beat_idx_q <= rxln_beat_idx_q + 1'b1;
        end
      end
    end
  end

  reg                      rxln_valid_s3;
  reg                      rxln_skip_s3;
  reg [MRT_BEAT_IDX_W-1:0] rxln_idx_s3;
  reg [    MRT_BEAT_W-1:0] rxln_word_s3;

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_valid_s3 <= 1'b0;
      rxln_skip_s3  <= 1'b0;
      rxln_idx_s3   <= 2'd0;
    end else begin
      rxln_valid_s3 <= rxln_active_rx;
      rxln_skip_s3  <= rxln_skip_now;
      rxln_idx_s3   <= rxln_beat_idx_q;
    end
  end

  always @(posedge rx_clk) begin
    rxln_word_s3 <= rxln_skip_now ? rxln_word_s2 : (rxln_word_s2 ^ rxln_keystream);
  end

  // stage 4: beat write
  // At 8 lanes the first word of a beat waits in stage 3, and the beat goes
  // to mrt_rxeb in the word time of its second word, which is descrambled on
  // the way and skips both registers. That takes two cycles out of the 8-lane
  // latency. The second word's skip flag and keystream come from flops only,
  // which keeps the pattern match off the path into the buffer. 16 lanes
  // still write from the stage 4 register.
  wire [HALF_W-1:0] rxln_second_plain;

  assign rxln_second_plain = rxln_skip_half_q ? rxln_word_s2[HALF_W-1:0] :
      (rxln_word_s2[HALF_W-1:0] ^ rxln_keystream[MRT_BEAT_W-1:HALF_W]);

  reg                  rxln_valid_s4;
  reg [ MRT_TAG_W-1:0] rxln_tag_s4;
  reg [MRT_BEAT_W-1:0] rxln_word_s4;

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_valid_s4 <= 1'b0;
      rxln_tag_s4   <= {MRT_TAG_W{1'b0}};
    end else begin
      rxln_valid_s4 <= rxln_valid_s3 && !rxln_width8_rx;
      if (rxln_valid_s3 && !rxln_width8_rx) begin
        rxln_tag_s4 <= rxln_skip_s3 ? {1'b1, 2'd0} : {1'b0, rxln_idx_s3};
      end
    end
  end

  always @(posedge rx_clk) begin
    if (rxln_valid_s3 && !rxln_width8_rx) begin
      rxln_word_s4 <= rxln_word_s3;
    end
  end

  always @(*) begin
    if (rxln_width8_rx) begin
      rxeb_wr_valid = rxln_active_rx && rxln_second_half;
      rxeb_wr_tag   = rxln_skip_half_q ? {1'b1, 2'd0} : {1'b0, rxln_beat_idx_q};
      rxeb_wr_data  = {rxln_second_plain, rxln_word_s3[HALF_W-1:0]};
    end else begin
      rxeb_wr_valid = rxln_valid_s4;
      rxeb_wr_tag   = rxln_tag_s4;
      rxeb_wr_data  = rxln_word_s4;
    end
  end

  // alignment loss: no skip set for 16,384 beats
  reg [QUIET_W-1:0] rxln_quiet_q;
  reg               rxln_lost_rx;

  always @(posedge rx_clk or negedge rxln_rx_rst_n) begin
    if (!rxln_rx_rst_n) begin
      rxln_quiet_q <= {QUIET_W{1'b0}};
      rxln_lost_rx <= 1'b0;
    end else if (!rxln_active_rx) begin
      rxln_quiet_q <= {QUIET_W{1'b0}};
      rxln_lost_rx <= rxln_lost_rx && rxln_data_mode;
    end else if (rxln_beat_done) begin
      if (rxln_skip_now) begin
        rxln_quiet_q <= {QUIET_W{1'b0}};
      end else if (rxln_quiet_q != QUIET_LAST) begin
        rxln_quiet_q <= rxln_quiet_q + 1'b1;
      end else begin
        rxln_lost_rx <= 1'b1;
      end
    end
  end

  // status back to clk
  wire rxln_deskewed_rx;

  assign rxln_deskewed_rx = (rxln_ds_q == DS_SDS) || (rxln_ds_q == DS_SDS_TAIL) || rxln_active_rx;

  mrt_rxln_cross u_cross (
      .clk                (clk),
      .rst_n              (rst_n),
      .rx_clk             (rx_clk),
      .rx_rst_n           (rx_rst_n),
      .trn_rx_mode        (trn_rx_mode),
      .trn_rx_width8      (trn_rx_width8),
      .trn_rx_map         (trn_rx_map),
      .trn_rx_test_start  (trn_rx_test_start),
      .cross_rx_rst_n     (rxln_rx_rst_n),
      .cross_mode_rx      (rxln_mode_rx),
      .cross_width8_rx    (rxln_width8_rx),
      .cross_map_rx       (rxln_map_rx),
      .cross_test_start_rx(rxln_test_start_rx),
      .cross_start_tgl_rx (rxln_start_tgl_rx),
      .cross_lost_rx      (rxln_lost_rx),
      .cross_active_rx    (rxln_active_rx),
      .cross_deskewed_rx  (rxln_deskewed_rx),
      .cross_done_tgl_rx  (rxln_done_tgl_rx),
      .cross_done_tag_rx  (rxln_done_tag_rx),
      .cross_errors_rx    (rxln_err_result_rx),
      .cross_good_rx      (rxln_good_rx),
      .cross_id_rx        (rxln_id_rx),
      .cross_locked_rx    (rxln_locked_rx),
      .rxln_lane_locked   (rxln_lane_locked),
      .rxln_lane_id       (rxln_lane_id),
      .rxln_test_done     (rxln_test_done),
      .rxln_lane_good     (rxln_lane_good),
      .rxln_lane_errors   (rxln_lane_errors),
      .rxln_deskewed      (rxln_deskewed),
      .rxln_active        (rxln_active),
      .rxln_align_lost    (rxln_align_lost),
      .rxln_rx_reset      (rxln_rx_reset)
  );

endmodule
