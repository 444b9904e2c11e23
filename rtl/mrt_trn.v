// Link state machine of one port. It walks the hop through DETECT, LANE_TEST,
// CONFIG and ALIGN into ACTIVE, agreeing every step with the neighbor through
// TRN messages on the sideband, and retrains or takes the hop down on the
// triggers it watches while active. Every training step has a 65,536-cycle
// timeout, and a failed attempt waits 4,096 cycles in DOWN before the next.
module mrt_trn (
    clk,
    rst_n,
    csr_trn_enable,
    csr_trn_retrain,
    csr_trn_err_limit,
    csr_trn_retrain_limit,
    csr_trn_idle_limit,
    lpc_trn_sleep,
    lpc_trn_wake,
    rx_detect,
    trn_err_event,
    trn_progress,
    trn_good_flit,
    trn_rx_mode,
    trn_rx_width8,
    trn_rx_map,
    trn_rx_test_start,
    rxln_lane_locked,
    rxln_lane_id,
    rxln_test_done,
    rxln_lane_good,
    rxln_deskewed,
    rxln_active,
    rxln_align_lost,
    rxln_rx_reset,
    trn_tx_mode,
    trn_tx_lanes,
    trn_tx_width8,
    trn_tx_map,
    ftx_data_active,
    trn_sb_tx_valid,
    trn_sb_tx_msg,
    sb_trn_tx_ready,
    sb_trn_rx_valid,
    sb_trn_rx_msg,
    trn_state,
    trn_active,
    trn_width8,
    trn_kept,
    trn_nbr_null_ok,
    trn_rx_lanes,
    trn_lanes_capture,
    trn_hop_clear,
    trn_retrain_start,
    trn_lane_loss,
    trn_link_down,
    trn_fatal
);

  // only part of the shared definitions is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_defs.vh"
  `include "mrt_sb_defs.vh"
  `include "mrt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = MRT_PHYS_LANES;
  localparam IDX_W = MRT_LANE_IDX_W;
  localparam SLOT_CYCLE_W = 3;
  localparam ERR_NEW_W = 2;
  localparam ERR_SUM_W = MRT_ERR_LIMIT_W + 1;
  localparam WAIT_TIMER_W = 13;

  // timer thresholds, in cycles since the step began
  localparam [MRT_TRN_TIMER_W-1:0] STEP_TIMEOUT = 16'hFFFF;
  localparam [MRT_TRN_TIMER_W-1:0] DOWN_WAIT_LAST = 16'd4095;
  localparam [MRT_TRN_TIMER_W-1:0] DESKEW_SETTLE = 16'd63;

  // waits on the front end, in cycles since the wait began or the front end
  // left reset
  localparam [WAIT_TIMER_W-1:0] LOCK_SETTLE = 13'd255;
  localparam [WAIT_TIMER_W-1:0] LOCK_WAIT_LAST = 13'd8191;
  localparam [WAIT_TIMER_W-1:0] SDS_WAIT_LAST = 13'd1023;

  // phases inside a step
  localparam [MRT_TRN_PHASE_W-1:0] DT_SEND = 3'd0;
  localparam [MRT_TRN_PHASE_W-1:0] DT_WAIT = 3'd1;
  localparam [MRT_TRN_PHASE_W-1:0] LT_LOCK = 3'd0;
  localparam [MRT_TRN_PHASE_W-1:0] LT_TEST = 3'd1;
  localparam [MRT_TRN_PHASE_W-1:0] LT_MASK = 3'd2;
  localparam [MRT_TRN_PHASE_W-1:0] LT_SEND = 3'd3;
  localparam [MRT_TRN_PHASE_W-1:0] LT_WAIT = 3'd4;
  localparam [MRT_TRN_PHASE_W-1:0] LT_WIDTH = 3'd5;
  localparam [MRT_TRN_PHASE_W-1:0] CF_RANK = 3'd0;
  localparam [MRT_TRN_PHASE_W-1:0] CF_PICK = 3'd1;
  localparam [MRT_TRN_PHASE_W-1:0] CF_RXMAP = 3'd2;
  localparam [MRT_TRN_PHASE_W-1:0] CF_DESKEW = 3'd3;
  localparam [MRT_TRN_PHASE_W-1:0] CF_SEND = 3'd4;
  localparam [MRT_TRN_PHASE_W-1:0] AL_WAIT = 3'd0;
  localparam [MRT_TRN_PHASE_W-1:0] AL_DATA = 3'd1;

  localparam [MRT_LANE_MODE_W-1:0] MODE_OFF = 2'd0;
  localparam [MRT_LANE_MODE_W-1:0] MODE_TRAIN = 2'd1;
  localparam [MRT_LANE_MODE_W-1:0] MODE_DATA = 2'd2;

  input wire clk;
  input wire rst_n;
  // control from mrt_csr
  input wire csr_trn_enable;
  input wire csr_trn_retrain;
  input wire [MRT_ERR_LIMIT_W-1:0] csr_trn_err_limit;
  input wire [MRT_RETRAIN_LIMIT_W-1:0] csr_trn_retrain_limit;
  input wire [MRT_IDLE_LIMIT_W-1:0] csr_trn_idle_limit;
  input wire lpc_trn_sleep;
  input wire lpc_trn_wake;
  // PHY detect, asynchronous
  input wire [MRT_PHYS_LANES-1:0] rx_detect;
  // link layer events: {replay timeout, NAK received, NAK sent}
  input wire [MRT_LINK_EVENTS-1:0] trn_err_event;
  input wire trn_progress;
  input wire trn_good_flit;
  // mrt_rxln
  output reg [MRT_LANE_MODE_W-1:0] trn_rx_mode;
  output wire trn_rx_width8;
  output wire [MRT_LANE_MAP_W-1:0] trn_rx_map;
  output reg trn_rx_test_start;
  input wire [MRT_PHYS_LANES-1:0] rxln_lane_locked;
  input wire [MRT_LANE_ID_BUS_W-1:0] rxln_lane_id;
  input wire rxln_test_done;
  input wire [MRT_PHYS_LANES-1:0] rxln_lane_good;
  input wire rxln_deskewed;
  input wire rxln_active;
  input wire rxln_align_lost;
  input wire rxln_rx_reset;
  // mrt_ftx
  output reg [MRT_LANE_MODE_W-1:0] trn_tx_mode;
  output reg [MRT_PHYS_LANES-1:0] trn_tx_lanes;
  output wire trn_tx_width8;
  output wire [MRT_LANE_MAP_W-1:0] trn_tx_map;
  input wire ftx_data_active;
  // mrt_sb
  output reg trn_sb_tx_valid;
  output reg [MRT_SB_CLIENT_W-1:0] trn_sb_tx_msg;
  input wire sb_trn_tx_ready;
  input wire sb_trn_rx_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // upper body bits carry nothing for TRN
  input wire [MRT_SB_CLIENT_W-1:0] sb_trn_rx_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  // status and events
  output wire [MRT_LSTATE_W-1:0] trn_state;
  output reg trn_active;
  output reg trn_width8;
  output wire trn_kept;
  output reg trn_nbr_null_ok;
  output wire [MRT_PHYS_LANES-1:0] trn_rx_lanes;
  output wire trn_lanes_capture;
  output reg trn_hop_clear;
  output reg trn_retrain_start;
  output reg trn_lane_loss;
  output reg trn_link_down;
  output reg trn_fatal;

  function automatic [IDX_W-1:0] count_lanes;
    input [LANES-1:0] mask;
    integer lane;
    begin
      count_lanes = {IDX_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        count_lanes = count_lanes + {{(IDX_W - 1) {1'b0}}, mask[lane]};
      end
    end
  endfunction

  function automatic [MRT_SB_CLIENT_W-1:0] trn_message;
    input [MRT_SB_KIND_W-1:0] kind;
    input kept;
    input [LANES-1:0] mask;
    begin
      trn_message = {
        {(MRT_SB_BODY_W - MRT_SB_TRN_MASK_LSB - MRT_SB_TRN_MASK_W) {1'b0}},
        mask,
        kept,
        kind,
        MRT_SB_OP_TRN
      };
      // NULL_OK shares bit 5 with the lane mask of TRN_LANES
      if (kind == MRT_TRN_DETECT) begin
        trn_message[MRT_SB_CLIENT_BODY_LSB+MRT_SB_TRN_NULL_OK_BIT] = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // state
  // ---------------------------------------------------------------------
  reg  [       MRT_LSTATE_W-1:0] trn_step;
  reg  [    MRT_TRN_PHASE_W-1:0] trn_phase;
  reg  [    MRT_TRN_TIMER_W-1:0] trn_timer;
  reg                            trn_down_wait;
  reg                            trn_down_owed;
  reg                            trn_kept_state;
  reg                            trn_retraining;
  reg  [MRT_RETRAIN_LIMIT_W-1:0] trn_retrain_count;
  reg  [       WAIT_TIMER_W-1:0] trn_wait_timer;
  reg                            trn_sds_missed;

  reg  [       MRT_LSTATE_W-1:0] trn_step_next;
  reg  [    MRT_TRN_PHASE_W-1:0] trn_phase_next;
  reg                            trn_wait_next;
  reg                            trn_lose_state;
  reg                            trn_fatal_now;
  reg                            trn_fresh_now;
  reg                            trn_send_now;
  reg  [      MRT_SB_KIND_W-1:0] trn_send_kind;

  wire                           trn_tx_free;
  wire                           trn_training;
  wire                           trn_width_fail;
  wire                           trn_fail;
  wire                           trn_retrain_need;
  wire                           trn_at_limit;
  wire                           trn_enter_detect;
  wire                           trn_enter_active;
  wire                           trn_rx_lost;
  wire                           trn_sds_retrain;

  // ---------------------------------------------------------------------
  // lane detect
  // ---------------------------------------------------------------------
  wire [              LANES-1:0] trn_detect_s;
  reg  [              IDX_W-1:0] trn_detect_count;
  wire                           trn_detect_ok;

  mrt_sync #(
      .WIDTH      (LANES),
      .STAGES     (2),
      .RESET_VALUE({LANES{1'b0}})
  ) u_detect_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_detect),
      .q    (trn_detect_s)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_detect_count <= {IDX_W{1'b0}};
    end else begin
      trn_detect_count <= count_lanes(trn_detect_s);
    end
  end

  assign trn_detect_ok = (trn_detect_count >= 5'd8);

  // ---------------------------------------------------------------------
  // neighbor messages
  // ---------------------------------------------------------------------
  wire [MRT_SB_KIND_W-1:0] trn_rx_kind;
  wire                     trn_rx_trn;
  wire                     trn_rx_detect;
  wire                     trn_rx_lanes_msg;
  wire                     trn_rx_aligned;
  wire                     trn_rx_down;

  reg                      trn_nbr_detect;
  reg                      trn_nbr_kept;
  reg                      trn_nbr_null_ok_held;
  reg                      trn_nbr_lanes;
  reg  [        LANES-1:0] trn_nbr_mask;
  reg                      trn_nbr_aligned;
  wire                     trn_consume_detect;
  wire                     trn_consume_lanes;

  assign trn_rx_kind = sb_trn_rx_msg[MRT_SB_CLIENT_BODY_LSB+MRT_SB_KIND_LSB+:MRT_SB_KIND_W];
  assign trn_rx_trn = sb_trn_rx_valid && (sb_trn_rx_msg[MRT_SB_OP_W-1:0] == MRT_SB_OP_TRN);
  assign trn_rx_detect = trn_rx_trn && (trn_rx_kind == MRT_TRN_DETECT);
  assign trn_rx_lanes_msg = trn_rx_trn && (trn_rx_kind == MRT_TRN_LANES);
  assign trn_rx_aligned = trn_rx_trn && (trn_rx_kind == MRT_TRN_ALIGNED);
  assign trn_rx_down = trn_rx_trn && (trn_rx_kind == MRT_TRN_DOWN);

  assign trn_consume_detect = (trn_step == MRT_LS_DETECT) && (trn_step_next == MRT_LS_LANE_TEST);
  assign trn_consume_lanes = (trn_step == MRT_LS_LANE_TEST) && (trn_step_next == MRT_LS_CONFIG);

  // A message is held until its step uses it. Messages are delivered in
  // order, so a DETECT voids older LANES and ALIGNED, and a DETECT held from
  // before ACTIVE belongs to the attempt that just finished.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_nbr_detect  <= 1'b0;
      trn_nbr_kept    <= 1'b0;
      trn_nbr_null_ok_held <= 1'b0;
      trn_nbr_lanes   <= 1'b0;
      trn_nbr_mask    <= {LANES{1'b0}};
      trn_nbr_aligned <= 1'b0;
    end else begin
      if (trn_rx_detect) begin
        trn_nbr_detect <= 1'b1;
        trn_nbr_kept <= sb_trn_rx_msg[MRT_SB_CLIENT_BODY_LSB+MRT_SB_TRN_KEPT_BIT];
        trn_nbr_null_ok_held <= sb_trn_rx_msg[MRT_SB_CLIENT_BODY_LSB+MRT_SB_TRN_NULL_OK_BIT];
      end else if (trn_rx_down || trn_consume_detect || trn_enter_active) begin
        trn_nbr_detect <= 1'b0;
      end

      if (trn_rx_lanes_msg) begin
        trn_nbr_lanes <= 1'b1;
        trn_nbr_mask  <= sb_trn_rx_msg[MRT_SB_CLIENT_BODY_LSB+MRT_SB_TRN_MASK_LSB+:LANES];
      end else if (trn_rx_detect || trn_rx_down || trn_consume_lanes) begin
        trn_nbr_lanes <= 1'b0;
      end

      if (trn_rx_aligned) begin
        trn_nbr_aligned <= 1'b1;
      end else if (trn_rx_detect || trn_rx_down || trn_enter_active) begin
        trn_nbr_aligned <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // lane test results, width and maps
  // ---------------------------------------------------------------------
  wire             trn_lanes_mask_load;
  wire             trn_lanes_rank_load;
  wire             trn_lanes_pick_load;
  wire             trn_lanes_rxmap_load;
  wire [LANES-1:0] trn_our_mask;
  wire [IDX_W-1:0] trn_our_count;
  wire [IDX_W-1:0] trn_nbr_count;
  wire [LANES-1:0] trn_tx_pick;
  wire [LANES-1:0] trn_rx_used;
  wire             trn_width16_ok;
  wire             trn_width8_ok;

  // A window that ends after training gave up on it is neither used nor
  // counted, so the capture is the step's own move to LT_MASK.
  assign trn_lanes_capture = (trn_step == MRT_LS_LANE_TEST) && (trn_phase == LT_TEST) &&
      (trn_step_next == MRT_LS_LANE_TEST) && (trn_phase_next == LT_MASK);
  assign trn_lanes_mask_load = (trn_step == MRT_LS_LANE_TEST) && (trn_phase == LT_MASK);
  assign trn_lanes_rank_load = (trn_step == MRT_LS_CONFIG) && (trn_phase == CF_RANK);
  assign trn_lanes_pick_load = (trn_step == MRT_LS_CONFIG) && (trn_phase == CF_PICK);
  assign trn_lanes_rxmap_load = (trn_step == MRT_LS_CONFIG) && (trn_phase == CF_RXMAP);

  mrt_trn_lanes u_lanes (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trn_lanes_capture   (trn_lanes_capture),
      .rxln_lane_good      (rxln_lane_good),
      .rxln_lane_id        (rxln_lane_id),
      .trn_lanes_mask_load (trn_lanes_mask_load),
      .trn_lanes_rank_load (trn_lanes_rank_load),
      .trn_lanes_pick_load (trn_lanes_pick_load),
      .trn_lanes_rxmap_load(trn_lanes_rxmap_load),
      .trn_nbr_mask        (trn_nbr_mask),
      .trn_width8          (trn_width8),
      .trn_rx_lanes        (trn_rx_lanes),
      .trn_our_mask        (trn_our_mask),
      .trn_our_count       (trn_our_count),
      .trn_nbr_count       (trn_nbr_count),
      .trn_tx_map          (trn_tx_map),
      .trn_rx_map          (trn_rx_map),
      .trn_tx_pick         (trn_tx_pick),
      .trn_rx_used         (trn_rx_used)
  );

  assign trn_width16_ok = (trn_our_count >= 5'd16) && (trn_nbr_count >= 5'd16);
  assign trn_width8_ok = (trn_our_count >= 5'd8) && (trn_nbr_count >= 5'd8);
  assign trn_width_fail = (trn_step == MRT_LS_LANE_TEST) && (trn_phase == LT_WIDTH) &&
      !trn_width8_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_width8 <= 1'b0;
    end else if (trn_consume_lanes) begin
      trn_width8 <= !trn_width16_ok;
    end
  end

  assign trn_rx_width8 = trn_width8;
  assign trn_tx_width8 = trn_width8;

  // ---------------------------------------------------------------------
  // retrain triggers
  // ---------------------------------------------------------------------
  reg  [ MRT_ERR_LIMIT_W-1:0] trn_err_count;
  reg  [MRT_IDLE_LIMIT_W-1:0] trn_idle_slots;
  reg  [    SLOT_CYCLE_W-1:0] trn_slot_cycle;
  reg                         trn_trigger_s1;
  reg                         trn_lane_lost_s1;
  wire                        trn_lane_lost;
  wire [       ERR_NEW_W-1:0] trn_err_new;
  wire [       ERR_SUM_W-1:0] trn_err_sum;
  wire                        trn_slot_end;
  wire                        trn_in_active;

  assign trn_in_active = (trn_step == MRT_LS_ACTIVE);
  assign trn_err_new = {1'b0, trn_err_event[MRT_EVENT_NAK_SENT]} +
      {1'b0, trn_err_event[MRT_EVENT_NAK_RCVD]} + {1'b0, trn_err_event[MRT_EVENT_TIMEOUT]};
  assign trn_err_sum = {1'b0, trn_err_count} + {{(ERR_SUM_W - ERR_NEW_W) {1'b0}}, trn_err_new};
  assign trn_slot_end = (trn_slot_cycle == (trn_width8 ? 3'd7 : 3'd3));
  assign trn_lane_lost = (|(trn_rx_used & ~trn_detect_s)) || rxln_align_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_err_count <= {MRT_ERR_LIMIT_W{1'b0}};
      trn_idle_slots <= 16'd0;
      trn_slot_cycle <= 3'd0;
      trn_trigger_s1 <= 1'b0;
      trn_lane_lost_s1 <= 1'b0;
    end else begin
      if (trn_enter_active) begin
        trn_err_count <= {MRT_ERR_LIMIT_W{1'b0}};
      end else if (trn_progress) begin
        trn_err_count <= {{(MRT_ERR_LIMIT_W - ERR_NEW_W) {1'b0}}, trn_err_new};
      end else if (trn_err_sum[MRT_ERR_LIMIT_W]) begin
        trn_err_count <= {MRT_ERR_LIMIT_W{1'b1}};
      end else begin
        trn_err_count <= trn_err_sum[MRT_ERR_LIMIT_W-1:0];
      end

      if (!trn_in_active) begin
        trn_slot_cycle <= 3'd0;
        trn_idle_slots <= 16'd0;
      end else begin
        trn_slot_cycle <= trn_slot_end ? 3'd0 : trn_slot_cycle + 3'd1;
        if (trn_good_flit) begin
          trn_idle_slots <= 16'd0;
        end else if (trn_slot_end && (trn_idle_slots != 16'hFFFF)) begin
          trn_idle_slots <= trn_idle_slots + 16'd1;
        end
      end

      trn_trigger_s1 <= trn_in_active && !trn_enter_detect && (
          ((csr_trn_err_limit != 8'd0) && (trn_err_count >= csr_trn_err_limit)) ||
          ((csr_trn_idle_limit != 16'd0) && (trn_idle_slots >= csr_trn_idle_limit)) ||
          trn_lane_lost || csr_trn_retrain);
      trn_lane_lost_s1 <= trn_in_active && !trn_enter_detect && trn_lane_lost;
    end
  end

  assign trn_retrain_need = (trn_in_active && (trn_trigger_s1 || trn_nbr_detect)) ||
      trn_sds_retrain;

  // ---------------------------------------------------------------------
  // step sequencing
  // ---------------------------------------------------------------------
  assign trn_tx_free = !trn_sb_tx_valid;
  assign trn_training = (trn_step == MRT_LS_DETECT) || (trn_step == MRT_LS_LANE_TEST) ||
      (trn_step == MRT_LS_CONFIG) || (trn_step == MRT_LS_ALIGN);
  assign trn_fail = (trn_training && (trn_timer == STEP_TIMEOUT)) || trn_width_fail;
  assign trn_at_limit = trn_kept_state && (trn_retrain_count >= csr_trn_retrain_limit);

  // receive front end in reset or cleared by one
  assign trn_rx_lost = rxln_rx_reset || rxln_align_lost;

  // A receive reset after our TRN_ALIGNED can hide the neighbor's SDS. If
  // none is seen within SDS_WAIT_LAST cycles after our own, we retrain. The
  // neighbor is ACTIVE by the time our TRN_DETECT arrives, a sideband message
  // after our TRN_ALIGNED, so it takes it as a trigger rather than holding it.
  assign trn_sds_retrain = (trn_step == MRT_LS_ALIGN) && (trn_phase == AL_DATA) &&
      trn_sds_missed && !rxln_active && (trn_wait_timer >= SDS_WAIT_LAST);

  always @(*) begin
    trn_step_next  = trn_step;
    trn_phase_next = trn_phase;
    trn_wait_next  = trn_down_wait;
    trn_lose_state = 1'b0;
    trn_fatal_now  = 1'b0;
    trn_fresh_now  = 1'b0;
    trn_send_now   = 1'b0;
    trn_send_kind  = MRT_TRN_DETECT;

    if (trn_rx_down) begin
      // the neighbor took the hop down
      trn_lose_state = trn_kept_state;
      if (trn_step != MRT_LS_DOWN) begin
        trn_step_next  = MRT_LS_DOWN;
        trn_phase_next = 3'd0;
        trn_wait_next  = 1'b1;
      end
    end else if (!csr_trn_enable) begin
      if (trn_step != MRT_LS_DOWN) begin
        trn_step_next  = MRT_LS_DOWN;
        trn_phase_next = 3'd0;
        trn_wait_next  = 1'b0;
      end
    end else if (trn_fail || trn_retrain_need) begin
      if (trn_at_limit) begin
        trn_lose_state = 1'b1;
        trn_fatal_now  = 1'b1;
        trn_step_next  = MRT_LS_DOWN;
        trn_phase_next = 3'd0;
        trn_wait_next  = 1'b1;
      end else if (trn_fail) begin
        trn_step_next  = MRT_LS_DOWN;
        trn_phase_next = 3'd0;
        trn_wait_next  = 1'b1;
      end else begin
        trn_step_next  = MRT_LS_DETECT;
        trn_phase_next = DT_SEND;
      end
    end else begin
      case (trn_step)
        MRT_LS_DOWN: begin
          if (trn_detect_ok && !trn_down_owed &&
              (!trn_down_wait || (trn_timer >= DOWN_WAIT_LAST))) begin
            trn_step_next  = MRT_LS_DETECT;
            trn_phase_next = DT_SEND;
          end
        end

        MRT_LS_DETECT: begin
          if ((trn_phase == DT_SEND) && trn_tx_free) begin
            trn_send_now   = 1'b1;
            trn_send_kind  = MRT_TRN_DETECT;
            trn_phase_next = DT_WAIT;
          end else if ((trn_phase == DT_WAIT) && trn_nbr_detect) begin
            trn_fresh_now  = !(trn_kept_state && trn_nbr_kept);
            trn_step_next  = MRT_LS_LANE_TEST;
            trn_phase_next = LT_LOCK;
          end
        end

        MRT_LS_LANE_TEST: begin
          case (trn_phase)
            LT_LOCK: begin
              // wait for the neighbor's training sets to lock every detected lane
              if ((trn_wait_timer >= LOCK_SETTLE) &&
                  (((trn_detect_s & ~rxln_lane_locked) == {LANES{1'b0}}) ||
                   (trn_wait_timer >= LOCK_WAIT_LAST))) begin
                trn_phase_next = LT_TEST;
              end
            end
            // A receive reset clears the window, so it starts again after a new
            // lock wait. A done in the cycle of our start is that of an older window.
            LT_TEST: begin
              if (trn_rx_lost) begin
                trn_phase_next = LT_LOCK;
              end else if (rxln_test_done && !trn_rx_test_start) begin
                trn_phase_next = LT_MASK;
              end
            end
            LT_MASK: trn_phase_next = LT_SEND;
            LT_SEND: begin
              if (trn_tx_free) begin
                trn_send_now   = 1'b1;
                trn_send_kind  = MRT_TRN_LANES;
                trn_phase_next = LT_WAIT;
              end
            end
            LT_WAIT: if (trn_nbr_lanes) trn_phase_next = LT_WIDTH;
            default: begin
              trn_step_next  = MRT_LS_CONFIG;
              trn_phase_next = CF_RANK;
            end
          endcase
        end

        MRT_LS_CONFIG: begin
          case (trn_phase)
            CF_RANK:  trn_phase_next = CF_PICK;
            CF_PICK:  trn_phase_next = CF_RXMAP;
            CF_RXMAP: trn_phase_next = CF_DESKEW;
            CF_DESKEW: begin
              if ((trn_timer >= DESKEW_SETTLE) && rxln_deskewed) trn_phase_next = CF_SEND;
            end
            // no SDS comes before our TRN_ALIGNED, so the deskew can simply run again
            default: begin
              if (trn_rx_lost) begin
                trn_phase_next = CF_DESKEW;
              end else if (trn_tx_free) begin
                trn_send_now   = 1'b1;
                trn_send_kind  = MRT_TRN_ALIGNED;
                trn_step_next  = MRT_LS_ALIGN;
                trn_phase_next = AL_WAIT;
              end
            end
          endcase
        end

        MRT_LS_ALIGN: begin
          if ((trn_phase == AL_WAIT) && trn_nbr_aligned) begin
            trn_phase_next = AL_DATA;
          end else if ((trn_phase == AL_DATA) && rxln_active && ftx_data_active) begin
            trn_step_next  = MRT_LS_ACTIVE;
            trn_phase_next = 3'd0;
          end
        end

        MRT_LS_ACTIVE: begin
          if (lpc_trn_sleep) begin
            trn_step_next  = MRT_LS_LOW_POWER;
            trn_phase_next = 3'd0;
          end
        end

        // a TRN_DETECT held here means the neighbor left low power without us
        MRT_LS_LOW_POWER: begin
          if (lpc_trn_wake || trn_nbr_detect) begin
            trn_step_next  = MRT_LS_DETECT;
            trn_phase_next = DT_SEND;
          end
        end

        default: begin
          trn_step_next  = MRT_LS_DOWN;
          trn_phase_next = 3'd0;
          trn_wait_next  = 1'b0;
        end
      endcase
    end
  end

  assign trn_enter_detect = (trn_step_next == MRT_LS_DETECT) && (trn_step != MRT_LS_DETECT);
  assign trn_enter_active = (trn_step_next == MRT_LS_ACTIVE) && (trn_step != MRT_LS_ACTIVE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_step      <= MRT_LS_DOWN;
      trn_phase     <= 3'd0;
      trn_timer     <= 16'd0;
      trn_down_wait <= 1'b0;
    end else begin
      trn_step      <= trn_step_next;
      trn_phase     <= trn_phase_next;
      trn_down_wait <= trn_wait_next;
      if (trn_step_next != trn_step) begin
        trn_timer <= 16'd0;
      end else if (trn_timer != STEP_TIMEOUT) begin
        trn_timer <= trn_timer + 16'd1;
      end
    end
  end

  // lock wait of the lane test and SDS wait after our own SDS, both
  // restarted while the front end is in reset
  wire trn_lock_wait;
  wire trn_sds_wait;

  assign trn_lock_wait = (trn_step == MRT_LS_LANE_TEST) && (trn_phase == LT_LOCK);
  assign trn_sds_wait  = (trn_step == MRT_LS_ALIGN) && (trn_phase == AL_DATA) && ftx_data_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_wait_timer <= {WAIT_TIMER_W{1'b0}};
    end else if (!(trn_lock_wait || trn_sds_wait) || trn_rx_lost) begin
      trn_wait_timer <= {WAIT_TIMER_W{1'b0}};
    end else if (trn_wait_timer != {WAIT_TIMER_W{1'b1}}) begin
      trn_wait_timer <= trn_wait_timer + 1'b1;
    end
  end

  // receive reset seen in ALIGN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_sds_missed <= 1'b0;
    end else if (trn_step != MRT_LS_ALIGN) begin
      trn_sds_missed <= 1'b0;
    end else if (trn_rx_lost) begin
      trn_sds_missed <= 1'b1;
    end
  end

  // hop state and retrain accounting
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_kept_state    <= 1'b0;
      trn_retraining    <= 1'b0;
      trn_retrain_count <= 4'd0;
      trn_down_owed     <= 1'b0;
    end else begin
      if (trn_lose_state || trn_fresh_now) begin
        trn_kept_state <= 1'b0;
      end else if (trn_enter_active) begin
        trn_kept_state <= 1'b1;
      end

      if (trn_lose_state || trn_fresh_now || trn_enter_active) begin
        trn_retraining <= 1'b0;
      end else if (trn_enter_detect && trn_kept_state) begin
        trn_retraining <= 1'b1;
      end

      if (trn_progress || trn_lose_state || trn_fresh_now) begin
        trn_retrain_count <= 4'd0;
      end else if (trn_enter_detect && trn_kept_state && (trn_retrain_count != 4'hF)) begin
        trn_retrain_count <= trn_retrain_count + 4'd1;
      end

      if (trn_fatal_now) begin
        trn_down_owed <= 1'b1;
      end else if ((trn_step == MRT_LS_DOWN) && trn_tx_free) begin
        trn_down_owed <= 1'b0;
      end
    end
  end

  assign trn_kept = trn_kept_state;

  // neighbor accepts nullified flits
  // Every TRN_DETECT sets it at once. A fresh link-up clears the hop state
  // after the TRN_DETECT that started it, so it takes that message's bit
  // again there instead of dropping to 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_nbr_null_ok <= 1'b0;
    end else if (trn_lose_state || trn_rx_down) begin
      trn_nbr_null_ok <= 1'b0;
    end else if (trn_rx_detect) begin
      trn_nbr_null_ok <= sb_trn_rx_msg[MRT_SB_CLIENT_BODY_LSB+MRT_SB_TRN_NULL_OK_BIT];
    end else if (trn_fresh_now) begin
      trn_nbr_null_ok <= trn_nbr_null_ok_held;
    end
  end

  assign trn_state = (trn_retraining && (trn_step != MRT_LS_ACTIVE)) ? MRT_LS_RETRAIN : trn_step;

  // event pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_hop_clear     <= 1'b0;
      trn_retrain_start <= 1'b0;
      trn_lane_loss     <= 1'b0;
      trn_link_down     <= 1'b0;
      trn_fatal         <= 1'b0;
      trn_rx_test_start <= 1'b0;
    end else begin
      trn_hop_clear <= trn_lose_state || trn_fresh_now;
      trn_retrain_start <= trn_enter_detect && trn_kept_state;
      trn_lane_loss <= trn_in_active && trn_lane_lost_s1;
      trn_link_down <= trn_lose_state || (trn_fresh_now && trn_kept_state);
      trn_fatal <= trn_fatal_now;
      trn_rx_test_start <= (trn_step == MRT_LS_LANE_TEST) && (trn_step_next == MRT_LS_LANE_TEST) &&
          (trn_phase == LT_LOCK) && (trn_phase_next == LT_TEST);
    end
  end

  // ---------------------------------------------------------------------
  // mode outputs follow the next step
  // ---------------------------------------------------------------------
  wire trn_next_train_all;
  wire trn_next_chosen;
  wire trn_rx_rearm;

  assign trn_next_train_all = (trn_step_next == MRT_LS_LANE_TEST) ||
      ((trn_step_next == MRT_LS_CONFIG) && (trn_phase_next < CF_DESKEW));
  assign trn_next_chosen = ((trn_step_next == MRT_LS_CONFIG) && (trn_phase_next >= CF_DESKEW)) ||
      (trn_step_next == MRT_LS_ALIGN) || (trn_step_next == MRT_LS_ACTIVE);

  // The front end comes out of reset with rxln_align_lost set, and only a
  // mode other than data clears it. Train mode until a cycle after the reset
  // ends lets a deskew in CONFIG or ALIGN lead to ACTIVE without a retrain.
  assign trn_rx_rearm = rxln_rx_reset && (trn_step_next != MRT_LS_ACTIVE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_tx_mode  <= MODE_OFF;
      trn_tx_lanes <= {LANES{1'b0}};
      trn_rx_mode  <= MODE_OFF;
      trn_active   <= 1'b0;
    end else begin
      trn_active <= (trn_step_next == MRT_LS_ACTIVE);
      if (trn_next_train_all) begin
        trn_tx_mode  <= MODE_TRAIN;
        trn_tx_lanes <= {LANES{1'b1}};
        trn_rx_mode  <= MODE_TRAIN;
      end else if (trn_next_chosen) begin
        trn_tx_mode <= (((trn_step_next == MRT_LS_ALIGN) && (trn_phase_next == AL_DATA)) ||
                        (trn_step_next == MRT_LS_ACTIVE)) ? MODE_DATA : MODE_TRAIN;
        trn_tx_lanes <= trn_tx_pick;
        trn_rx_mode <= trn_rx_rearm ? MODE_TRAIN : MODE_DATA;
      end else begin
        trn_tx_mode  <= MODE_OFF;
        trn_tx_lanes <= {LANES{1'b0}};
        trn_rx_mode  <= MODE_OFF;
      end
    end
  end

  // ---------------------------------------------------------------------
  // messages to the neighbor
  // ---------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_sb_tx_valid <= 1'b0;
      trn_sb_tx_msg   <= {MRT_SB_CLIENT_W{1'b0}};
    end else if (trn_sb_tx_valid) begin
      if (sb_trn_tx_ready) begin
        trn_sb_tx_valid <= 1'b0;
      end
    end else if (trn_send_now) begin
      trn_sb_tx_valid <= 1'b1;
      trn_sb_tx_msg <= trn_message(
          trn_send_kind,
          trn_kept_state && (trn_send_kind == MRT_TRN_DETECT),
          (trn_send_kind == MRT_TRN_LANES) ? trn_our_mask : {LANES{1'b0}}
      );
    end else if (trn_down_owed && (trn_step == MRT_LS_DOWN)) begin
      trn_sb_tx_valid <= 1'b1;
      trn_sb_tx_msg   <= trn_message(MRT_TRN_DOWN, 1'b0, {LANES{1'b0}});
    end
  end

endmodule
