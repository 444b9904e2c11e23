// Bit aligner and lane checker for one physical receive lane. A single
// comparator hunts for the training set marker by trying each of the 32 bit
// offsets for one full set (nine words, the first one still cut at the old
// offset), and the lane locks when the marker shows up again at the same
// offset eight words later. Once locked it tracks the word index inside the
// set, reads the transmit lane number from word 1 and counts words in error
// while the lane test window is open.
module mrt_rxln_align (
    rx_clk,
    rx_rst_n,
    align_clear,
    align_keep,
    align_word_s0,
    align_test_start,
    align_test_count,
    align_word_s1,
    align_locked,
    align_ts_idx,
    align_lane_id,
    align_id_valid,
    align_id_changed,
    align_errors
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, only some used here
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OFFSET_W = 5;
  localparam STATE_W = 2;
  localparam LANE_NUM_W = MRT_TS_LANE_W;
  localparam HUNT_W = 4;
  localparam [HUNT_W-1:0] HUNT_LAST = MRT_TS_WORDS;
  localparam TS_IDX_W = 3;
  localparam [TS_IDX_W-1:0] ID_WORD = MRT_TS_ID_WORD;
  localparam ERR_W = 11;
  localparam [ERR_W-1:0] ERR_MAX = {ERR_W{1'b1}};
  localparam [LANE_NUM_W-1:0] LAST_LANE = MRT_PHYS_LANES - 1;
  localparam MISS_LIMIT = 2;
  localparam MISS_W = 2;

  localparam [STATE_W-1:0] ST_HUNT = 2'd0;
  localparam [STATE_W-1:0] ST_CONFIRM = 2'd1;
  localparam [STATE_W-1:0] ST_LOCKED = 2'd2;

  input wire rx_clk;
  input wire rx_rst_n;
  input wire align_clear;
  input wire align_keep;
  input wire [MRT_LANE_W-1:0] align_word_s0;
  input wire align_test_start;
  input wire align_test_count;
  output reg [MRT_LANE_W-1:0] align_word_s1;
  output reg align_locked;
  output reg [TS_IDX_W-1:0] align_ts_idx;
  output reg [MRT_LANE_IDX_W-1:0] align_lane_id;
  output reg align_id_valid;
  output reg align_id_changed;
  output reg [ERR_W-1:0] align_errors;

  function [MRT_LANE_W-1:0] ts_fill;
    input [TS_IDX_W-1:0] word;
    begin
      case (word)
        3'd2: ts_fill = MRT_TS_FILL_2;
        3'd3: ts_fill = MRT_TS_FILL_3;
        3'd4: ts_fill = MRT_TS_FILL_4;
        3'd5: ts_fill = MRT_TS_FILL_5;
        3'd6: ts_fill = MRT_TS_FILL_6;
        3'd7: ts_fill = MRT_TS_FILL_7;
        default: ts_fill = MRT_TS_MARKER;
      endcase
    end
  endfunction

  // bit alignment
  reg [MRT_LANE_W-1:0] align_prev_s0;
  reg [OFFSET_W-1:0] align_offset_q;
  wire [2*MRT_LANE_W-1:0] align_window_s0;

  assign align_window_s0 = {align_word_s0, align_prev_s0};

  // Offsets 0 to 31 pick window bits 1 to 32 onward, so a lane that is
  // already word aligned takes the new word without an extra cycle.
  wire [OFFSET_W:0] align_start_s0;

  assign align_start_s0 = {1'b0, align_offset_q} + 1'b1;

  always @(posedge rx_clk) begin
    align_prev_s0 <= align_word_s0;
    align_word_s1 <= align_window_s0[align_start_s0+:MRT_LANE_W];
  end

  // marker hunt and lock
  reg  [STATE_W-1:0] align_state_q;
  reg  [ HUNT_W-1:0] align_hunt_q;
  reg  [ MISS_W-1:0] align_miss_q;
  wire               align_marker_s1;
  wire               align_set_start;

  assign align_marker_s1 = (align_word_s1 == MRT_TS_MARKER);
  assign align_set_start = (align_ts_idx == {TS_IDX_W{1'b0}});

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      align_state_q  <= ST_HUNT;
      align_offset_q <= {OFFSET_W{1'b1}};
      align_hunt_q   <= {HUNT_W{1'b0}};
      align_miss_q   <= 2'd0;
      align_ts_idx   <= {TS_IDX_W{1'b0}};
    end else if (align_clear) begin
      align_state_q <= ST_HUNT;
      align_hunt_q  <= {HUNT_W{1'b0}};
      align_miss_q  <= 2'd0;
    end else begin
      align_ts_idx <= align_ts_idx + 1'b1;
      case (align_state_q)
        ST_HUNT: begin
          if ((align_hunt_q != {HUNT_W{1'b0}}) && align_marker_s1) begin
            align_state_q <= ST_CONFIRM;
            align_ts_idx  <= 3'd1;
          end else if (align_hunt_q == HUNT_LAST) begin
            align_offset_q <= align_offset_q + 1'b1;
            align_hunt_q   <= {HUNT_W{1'b0}};
          end else begin
            align_hunt_q <= align_hunt_q + 1'b1;
          end
        end
        ST_CONFIRM: begin
          if (align_set_start) begin
            if (align_marker_s1) begin
              align_state_q <= ST_LOCKED;
              align_miss_q  <= 2'd0;
            end else begin
              align_state_q <= ST_HUNT;
              align_hunt_q  <= 4'd1;
            end
          end
        end
        default: begin
          if (align_set_start) begin
            if (align_marker_s1) begin
              align_miss_q <= 2'd0;
            end else if (align_keep) begin
              align_miss_q <= 2'd0;
            end else if (align_miss_q == MISS_LIMIT - 1) begin
              align_state_q <= ST_HUNT;
              align_hunt_q  <= 4'd1;
            end else begin
              align_miss_q <= align_miss_q + 1'b1;
            end
          end
        end
      endcase
    end
  end

  always @(*) begin
    align_locked = (align_state_q == ST_LOCKED);
  end

  // lane number from word 1
  wire                  align_id_word_s1;
  wire [LANE_NUM_W-1:0] align_id_raw_s1;
  wire                  align_id_ok_s1;

  assign align_id_word_s1 = align_locked && (align_ts_idx == ID_WORD);
  assign align_id_raw_s1 = align_word_s1[MRT_TS_LANE_LSB+:MRT_TS_LANE_W];
  assign align_id_ok_s1 = (align_word_s1[MRT_TS_TAG_LSB+:MRT_TS_TAG_W] == MRT_TS_ID_TAG) &&
      (align_word_s1[MRT_TS_LANE_INV_LSB+:MRT_TS_LANE_W] == ~align_id_raw_s1) &&
      (align_id_raw_s1 <= LAST_LANE);

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      align_lane_id    <= {MRT_LANE_IDX_W{1'b0}};
      align_id_valid   <= 1'b0;
      align_id_changed <= 1'b0;
    end else begin
      if (align_clear || !align_locked) begin
        align_id_valid <= 1'b0;
      end else if (align_id_word_s1 && align_id_ok_s1) begin
        align_lane_id  <= align_id_raw_s1[MRT_LANE_IDX_W-1:0];
        align_id_valid <= 1'b1;
      end

      if (align_test_start) begin
        align_id_changed <= 1'b0;
      end else if (align_test_count && align_id_word_s1 && align_id_ok_s1 && align_id_valid &&
                   (align_id_raw_s1[MRT_LANE_IDX_W-1:0] != align_lane_id)) begin
        align_id_changed <= 1'b1;
      end
    end
  end

  // word errors in the test window
  reg align_word_bad_s1;

  always @(*) begin
    if (!align_locked) begin
      align_word_bad_s1 = 1'b1;
    end else if (align_ts_idx == ID_WORD) begin
      align_word_bad_s1 = !align_id_ok_s1 ||
          (align_id_valid && (align_id_raw_s1[MRT_LANE_IDX_W-1:0] != align_lane_id));
    end else begin
      align_word_bad_s1 = (align_word_s1 != ts_fill(align_ts_idx));
    end
  end

  always @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      align_errors <= {ERR_W{1'b0}};
    end else if (align_test_start) begin
      align_errors <= {ERR_W{1'b0}};
    end else if (align_test_count && align_word_bad_s1 && (align_errors != ERR_MAX)) begin
      align_errors <= align_errors + 1'b1;
    end
  end

endmodule
