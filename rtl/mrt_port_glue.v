// Logic of one port between its units, kept in a module of its own so that it
// is laid out as a unit. It marks the closing beats of the receive stream that
// come too early, lets LP and TRN messages share the training client of the
// sideband, and merges the event pulses of the units into the hop counters, the
// interrupt events and one error log candidate per cycle.
module mrt_port_glue #(
    parameter SFB_DEPTH = 64
) (
    clk,
    rst_n,
    trn_active,
    rxeb_rd_valid,
    rxeb_rd_tag,
    port_rx_tag,
    lp_tx_valid,
    lp_tx_kind,
    lp_tx_ready,
    trn_sb_tx_valid,
    trn_sb_tx_msg,
    sb_trn_tx_ready,
    port_trn_tx_valid,
    port_trn_tx_msg,
    port_trn_tx_ready,
    sb_trn_rx_valid,
    sb_trn_rx_msg,
    lp_rx_valid,
    lp_rx_kind,
    lrx_commit_valid,
    lrx_commit_keep,
    lp_commit,
    rply_progress,
    lrx_commit_progress,
    port_trn_progress,
    rply_empty,
    lrx_nak_state,
    port_idle,
    txbuf_dropped,
    rply_dropped,
    rxeb_overflow,
    rxeb_underflow,
    rxeb_skip_inserted,
    rxeb_skip_deleted,
    txs_ev_flit,
    lrx_progress,
    lrx_duplicate,
    lrx_timeout,
    lrx_nak_sent,
    lrx_err_crc,
    lrx_err_uncorrectable,
    lrx_err_gap,
    lrx_err_no_credit,
    lrx_err_type,
    lrx_err_stack,
    lrx_err_credit,
    lrx_err_nop_seq,
    lrx_err_framing,
    lrx_err_hdr,
    rply_replay_start,
    rply_nak_rcvd,
    rply_proto_err,
    rply_oldest_entry,
    rply_oldest_seq,
    trn_retrain_start,
    trn_lane_loss,
    trn_link_down,
    trn_fatal,
    sb_err,
    trn_rx_width8,
    trn_rx_map,
    lrx_fix_lane_valid,
    lrx_fix_lane,
    evt_hop,
    evt_dropped_both,
    evt_lane_fix,
    evt_irq,
    err_valid,
    err_code,
    err_detail
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  `include "mrt_sb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = $clog2(SFB_DEPTH);

  input wire clk;
  input wire rst_n;

  // receive beat stream
  input wire trn_active;
  input wire rxeb_rd_valid;
  input wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  output wire [MRT_TAG_W-1:0] port_rx_tag;

  // training client of the sideband
  input wire lp_tx_valid;
  input wire [MRT_SB_KIND_W-1:0] lp_tx_kind;
  output wire lp_tx_ready;
  input wire trn_sb_tx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] trn_sb_tx_msg;
  output wire sb_trn_tx_ready;
  output wire port_trn_tx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] port_trn_tx_msg;
  input wire port_trn_tx_ready;
  input wire sb_trn_rx_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // only the op and kind fields are decoded here
  input wire [MRT_SB_CLIENT_W-1:0] sb_trn_rx_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire lp_rx_valid;
  output wire [MRT_SB_KIND_W-1:0] lp_rx_kind;

  // commits, progress and idle
  input wire lrx_commit_valid;
  input wire lrx_commit_keep;
  output wire lp_commit;
  input wire rply_progress;
  input wire lrx_commit_progress;
  output wire port_trn_progress;
  input wire rply_empty;
  input wire lrx_nak_state;
  output wire port_idle;

  // unit events
  input wire txbuf_dropped;
  input wire rply_dropped;
  input wire rxeb_overflow;
  input wire rxeb_underflow;
  input wire rxeb_skip_inserted;
  input wire rxeb_skip_deleted;
  input wire txs_ev_flit;
  input wire lrx_progress;
  input wire lrx_duplicate;
  input wire lrx_timeout;
  input wire lrx_nak_sent;
  input wire lrx_err_crc;
  input wire lrx_err_uncorrectable;
  input wire lrx_err_gap;
  input wire lrx_err_no_credit;
  input wire lrx_err_type;
  input wire lrx_err_stack;
  input wire lrx_err_credit;
  input wire lrx_err_nop_seq;
  input wire lrx_err_framing;
  input wire [MRT_HDR_W-1:0] lrx_err_hdr;
  input wire rply_replay_start;
  input wire rply_nak_rcvd;
  input wire rply_proto_err;
  input wire [ENTRY_W-1:0] rply_oldest_entry;
  input wire [MRT_SEQ_W-1:0] rply_oldest_seq;
  input wire trn_retrain_start;
  input wire trn_lane_loss;
  input wire trn_link_down;
  input wire trn_fatal;
  input wire sb_err;

  // corrected symbols
  input wire trn_rx_width8;
  input wire [MRT_LANE_MAP_W-1:0] trn_rx_map;
  input wire lrx_fix_lane_valid;
  input wire [MRT_BEAT_LANE_W-1:0] lrx_fix_lane;

  // counters, interrupt and error log
  output wire [MRT_HOP_COUNTERS-1:0] evt_hop;
  output wire evt_dropped_both;
  output reg [MRT_PHYS_LANES-1:0] evt_lane_fix;
  output wire [MRT_PORT_IRQ_W-1:0] evt_irq;
  output reg err_valid;
  output reg [MRT_ERRLOG_CODE_W-1:0] err_code;
  output reg [MRT_ERRLOG_DETAIL_W-1:0] err_detail;

  // closing beat gate
  // A closing beat ends a flit only after three flit beats since the last one
  // that did. An earlier one goes to mrt_fdec, mrt_lrx and the landing storage
  // as MRT_TAG_EARLY_CLOSE, which all of them take for a skip beat. The gate
  // reads flops only, because the beat tag already drives every landing slot.
  localparam FRAME_COUNT_W = 2;
  localparam [FRAME_COUNT_W-1:0] FRAME_FULL = 2'd3;
  localparam [MRT_BEAT_IDX_W-1:0] FRAME_CLOSE_IDX = 2'd3;

  reg  [FRAME_COUNT_W-1:0] port_frame_beats_q;
  wire                     port_rx_flit_beat;
  wire                     port_rx_close;
  wire                     port_rx_early;

  assign port_rx_flit_beat = rxeb_rd_valid & ~rxeb_rd_tag[MRT_TAG_SKIP];
  assign port_rx_close = port_rx_flit_beat & (rxeb_rd_tag[MRT_BEAT_IDX_W-1:0] == FRAME_CLOSE_IDX);
  assign port_rx_early = port_rx_close & (port_frame_beats_q != FRAME_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_frame_beats_q <= FRAME_FULL;
    end else if (!trn_active) begin
      port_frame_beats_q <= FRAME_FULL;
    end else if (port_rx_close && !port_rx_early) begin
      port_frame_beats_q <= {FRAME_COUNT_W{1'b0}};
    end else if (port_rx_flit_beat && (port_frame_beats_q != FRAME_FULL)) begin
      port_frame_beats_q <= port_frame_beats_q + 1'b1;
    end
  end

  assign port_rx_tag = port_rx_early ? MRT_TAG_EARLY_CLOSE : rxeb_rd_tag;

  // LP messages share the training client of the sideband and go first, so
  // LP_WAKE reaches the neighbor ahead of the TRN_DETECT of the wake. A
  // message on offer stays until the sideband takes it, whichever came first.
  wire port_lp_pick;
  reg  port_offer_held_q;
  reg  port_offer_lp_q;

  assign port_trn_tx_valid = lp_tx_valid | trn_sb_tx_valid;
  assign port_lp_pick = port_offer_held_q ? port_offer_lp_q : lp_tx_valid;
  assign port_trn_tx_msg = port_lp_pick ?
      {{(MRT_SB_BODY_W - MRT_SB_KIND_W) {1'b0}}, lp_tx_kind, MRT_SB_OP_LP} : trn_sb_tx_msg;
  assign lp_tx_ready = port_trn_tx_ready & port_lp_pick;
  assign sb_trn_tx_ready = port_trn_tx_ready & ~port_lp_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_offer_held_q <= 1'b0;
      port_offer_lp_q   <= 1'b0;
    end else begin
      port_offer_held_q <= port_trn_tx_valid & ~port_trn_tx_ready;
      port_offer_lp_q   <= port_lp_pick;
    end
  end

  assign lp_rx_valid = sb_trn_rx_valid && (sb_trn_rx_msg[MRT_SB_OP_W-1:0] == MRT_SB_OP_LP);
  assign lp_rx_kind = sb_trn_rx_msg[MRT_SB_CLIENT_BODY_LSB+MRT_SB_KIND_LSB+:MRT_SB_KIND_W];

  // commits, progress and idle
  assign lp_commit = lrx_commit_valid & lrx_commit_keep;
  assign port_trn_progress = rply_progress | lrx_commit_progress;
  assign port_idle = rply_empty & ~lrx_nak_state;

  // counter events, in the order of the per-hop counter table
  wire port_proto_err;
  wire port_eb_error;

  assign port_proto_err = lrx_err_no_credit | lrx_err_type | lrx_err_stack | lrx_err_credit |
      lrx_err_nop_seq | lrx_err_framing;
  assign port_eb_error = rxeb_overflow | rxeb_underflow;

  assign evt_hop = {
    txbuf_dropped | rply_dropped,
    port_eb_error,
    rxeb_skip_inserted,
    rxeb_skip_deleted,
    txs_ev_flit,
    lrx_progress,
    port_proto_err | rply_proto_err,
    lrx_duplicate,
    trn_retrain_start,
    lrx_timeout,
    rply_replay_start,
    rply_nak_rcvd,
    lrx_nak_sent,
    lrx_err_uncorrectable,
    lrx_err_crc,
    1'b0
  };

  // the buffer queue and the replay ring can both drop at one link down
  assign evt_dropped_both = txbuf_dropped & rply_dropped;

  // corrected symbol to its physical receive lane
  // At 8 lanes beat lanes L and L + 8 share logical lane L.
  wire [MRT_BEAT_LANE_W-1:0] port_fix_logical;
  wire [ MRT_LANE_IDX_W-1:0] port_fix_phys;

  assign port_fix_logical = trn_rx_width8 ? {1'b0, lrx_fix_lane[MRT_BEAT_LANE_W-2:0]} : lrx_fix_lane;
  assign port_fix_phys = trn_rx_map[MRT_LANE_IDX_W*port_fix_logical+:MRT_LANE_IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_lane_fix <= {MRT_PHYS_LANES{1'b0}};
    end else begin
      evt_lane_fix <= {{(MRT_PHYS_LANES - 1) {1'b0}}, lrx_fix_lane_valid} << port_fix_phys;
    end
  end

  // interrupt events: link down, retrain, protocol, flit error, elastic buffer, fatal, sideband
  assign evt_irq = {
    sb_err,
    trn_fatal,
    port_eb_error,
    lrx_err_crc | lrx_err_uncorrectable,
    port_proto_err | rply_proto_err,
    trn_retrain_start,
    trn_link_down
  };

  // first error of this cycle for the log
  always @(*) begin
    err_valid  = 1'b1;
    err_detail = {MRT_ERRLOG_DETAIL_W{1'b0}};
    if (trn_fatal) begin
      err_code = MRT_ERR_NO_PROGRESS;
      err_detail[ENTRY_W-1:0] = rply_oldest_entry;
      err_detail[16+:MRT_SEQ_W] = rply_oldest_seq;
    end else if (lrx_err_crc) begin
      err_code   = MRT_ERR_CRC_FAIL;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_uncorrectable) begin
      err_code   = MRT_ERR_UNCORRECTABLE;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_gap) begin
      err_code   = MRT_ERR_SEQ_GAP;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_no_credit) begin
      err_code   = MRT_ERR_NO_CREDIT;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_type) begin
      err_code   = MRT_ERR_UNKNOWN_TYPE;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_stack) begin
      err_code   = MRT_ERR_BAD_STACK;
      err_detail = lrx_err_hdr;
    end else if (rply_proto_err) begin
      err_code = MRT_ERR_ACK_WINDOW;
    end else if (lrx_err_credit) begin
      err_code   = MRT_ERR_CREDIT_WINDOW;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_nop_seq) begin
      err_code   = MRT_ERR_NOP_SEQ;
      err_detail = lrx_err_hdr;
    end else if (lrx_err_framing) begin
      err_code = MRT_ERR_EARLY_CLOSE;
    end else if (rxeb_overflow) begin
      err_code = MRT_ERR_EB_OVERFLOW;
    end else if (rxeb_underflow) begin
      err_code = MRT_ERR_EB_UNDERFLOW;
    end else if (trn_lane_loss) begin
      err_code = MRT_ERR_LANE_LOSS;
    end else if (sb_err) begin
      err_code = MRT_ERR_SB_CRC;
    end else begin
      err_valid = 1'b0;
      err_code  = {MRT_ERRLOG_CODE_W{1'b0}};
    end
  end

endmodule
