// One retimer port: receive front end, link receive, replay, transmit and training.
// The two store-and-forward buffers sit outside, in mrt_top, because each joins
// the receive side of one port to the transmit side of the other. The receive
// side of a port fills one buffer and returns its credits, and the transmit
// side drains the other one and frees its entries as acknowledgments arrive.
module mrt_port #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH  = 64,
    parameter RPLY_DEPTH = 64,
    parameter EB_DEPTH   = 8
) (
    clk,
    rst_n,
    rx_clk,
    rx_rst_n,
    rx_data,
    rx_detect,
    tx_data,
    tx_idle,
    sb_tx_clk,
    sb_tx_data,
    sb_rx_clk,
    sb_rx_data,
    port_rx_valid,
    port_rx_tag,
    port_rx_data,
    lrx_commit_valid,
    lrx_commit_keep,
    lrx_commit_stack,
    lrx_commit_fix,
    lrx_commit_fix_bytes,
    lrx_commit_fix_values,
    lrx_commit_fix_hdr,
    lrx_hold_valid,
    lrx_hold_stack,
    rxbuf_credit_ok,
    rxbuf_commit_done,
    rxbuf_cr_count,
    port_rxbuf_clear,
    txbuf_q_valid,
    txbuf_q_head,
    txbuf_hold_valid,
    txbuf_hold_stack,
    txbuf_width8,
    txs_q_pop,
    txs_q_stack,
    txs_rd_valid,
    txs_rd_entry,
    txbuf_rd_ready,
    txbuf_rd_valid,
    txbuf_rd_idx,
    txbuf_rd_data,
    txbuf_ct_valid,
    txbuf_ct_first,
    txbuf_ct_decided,
    txbuf_ct_clean,
    txbuf_ct_entry,
    txs_ct_want,
    txs_ct_good,
    txbuf_dropped,
    rply_free_valid,
    rply_free_entry,
    port_txbuf_flush,
    port_idle,
    lp_rx_valid,
    lp_rx_kind,
    lp_tx_valid,
    lp_tx_kind,
    lp_tx_ready,
    lp_commit,
    lp_sleep,
    lp_wake,
    fwd_sb_tx_valid,
    fwd_sb_tx_msg,
    sb_fwd_tx_ready,
    sb_fwd_rx_valid,
    sb_fwd_rx_msg,
    fwd_sb_rx_ready,
    sb_csr_rx_valid,
    sb_csr_rx_msg,
    csr_sb_tx_valid,
    csr_sb_tx_msg,
    sb_csr_tx_ready,
    cfg_en,
    cfg_retrain,
    cfg_err_limit,
    cfg_retrain_limit,
    cfg_idle_limit,
    cfg_replay_timeout,
    cfg_skip_interval,
    cfg_drr_quantum,
    cfg_ct_en,
    sts_state,
    sts_width8,
    sts_kept,
    sts_null_ok,
    sts_eb_fill,
    sts_rx_lanes,
    sts_tx_lanes,
    evt_hop,
    evt_corrected,
    evt_lane_fix,
    evt_lane_add,
    evt_lane_errors,
    evt_dropped_both,
    evt_nullified,
    evt_ct_good,
    evt_ct_null,
    evt_irq,
    err_valid,
    err_code,
    err_detail
);

  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  `include "mrt_sb_defs.vh"

  localparam ENTRY_W = $clog2(SFB_DEPTH);
  localparam CSR_LANE_ERR_BUS_W = MRT_PHYS_LANES * MRT_LANE_ERRORS_W;

  input wire clk;
  input wire rst_n;
  input wire rx_clk;
  input wire rx_rst_n;
  input wire [MRT_PHY_W-1:0] rx_data;
  input wire [MRT_PHYS_LANES-1:0] rx_detect;
  output wire [MRT_PHY_W-1:0] tx_data;
  output wire [MRT_PHYS_LANES-1:0] tx_idle;
  output wire sb_tx_clk;
  output wire sb_tx_data;
  input wire sb_rx_clk;
  input wire sb_rx_data;
  // receive side toward the buffer this port fills
  output wire port_rx_valid;
  output wire [MRT_TAG_W-1:0] port_rx_tag;
  output wire [MRT_BEAT_W-1:0] port_rx_data;
  output wire lrx_commit_valid;
  output wire lrx_commit_keep;
  output wire [MRT_STACK_W-1:0] lrx_commit_stack;
  output wire lrx_commit_fix;
  output wire [MRT_FIX_W-1:0] lrx_commit_fix_bytes;
  output wire [MRT_FIX_W-1:0] lrx_commit_fix_values;
  output wire [MRT_HDR_W-1:0] lrx_commit_fix_hdr;
  output wire lrx_hold_valid;
  output wire [MRT_STACK_W-1:0] lrx_hold_stack;
  input wire [NUM_STACKS-1:0] rxbuf_credit_ok;
  input wire rxbuf_commit_done;
  input wire [NUM_STACKS*MRT_SEQ_W-1:0] rxbuf_cr_count;
  output wire port_rxbuf_clear;
  // transmit side from the buffer that feeds this port
  input wire [NUM_STACKS-1:0] txbuf_q_valid;
  input wire [NUM_STACKS*ENTRY_W-1:0] txbuf_q_head;
  input wire txbuf_hold_valid;
  input wire [MRT_STACK_W-1:0] txbuf_hold_stack;
  input wire txbuf_width8;
  output wire txs_q_pop;
  output wire [MRT_STACK_W-1:0] txs_q_stack;
  output wire txs_rd_valid;
  output wire [ENTRY_W-1:0] txs_rd_entry;
  input wire txbuf_rd_ready;
  input wire txbuf_rd_valid;
  input wire [MRT_BEAT_IDX_W-1:0] txbuf_rd_idx;
  input wire [MRT_BEAT_W-1:0] txbuf_rd_data;
  input wire txbuf_ct_valid;
  input wire txbuf_ct_first;
  input wire txbuf_ct_decided;
  input wire txbuf_ct_clean;
  input wire [ENTRY_W-1:0] txbuf_ct_entry;
  output wire txs_ct_want;
  output wire txs_ct_good;
  input wire txbuf_dropped;
  output wire rply_free_valid;
  output wire [ENTRY_W-1:0] rply_free_entry;
  output wire port_txbuf_flush;
  output wire port_idle;
  // low-power messages and commands from mrt_lpc
  output wire lp_rx_valid;
  output wire [MRT_SB_KIND_W-1:0] lp_rx_kind;
  input wire lp_tx_valid;
  input wire [MRT_SB_KIND_W-1:0] lp_tx_kind;
  output wire lp_tx_ready;
  output wire lp_commit;
  input wire lp_sleep;
  input wire lp_wake;
  // sideband forwarding to and from the other port
  input wire fwd_sb_tx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] fwd_sb_tx_msg;
  output wire sb_fwd_tx_ready;
  output wire sb_fwd_rx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] sb_fwd_rx_msg;
  input wire fwd_sb_rx_ready;
  // register block
  output wire sb_csr_rx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] sb_csr_rx_msg;
  input wire csr_sb_tx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] csr_sb_tx_msg;
  output wire sb_csr_tx_ready;
  input wire cfg_en;
  input wire cfg_retrain;
  input wire [MRT_ERR_LIMIT_W-1:0] cfg_err_limit;
  input wire [MRT_RETRAIN_LIMIT_W-1:0] cfg_retrain_limit;
  input wire [MRT_IDLE_LIMIT_W-1:0] cfg_idle_limit;
  input wire [MRT_REPLAY_TIMEOUT_W-1:0] cfg_replay_timeout;
  input wire [MRT_SKIP_INTERVAL_W-1:0] cfg_skip_interval;
  input wire [NUM_STACKS*MRT_STACK_FIELD_W-1:0] cfg_drr_quantum;
  input wire cfg_ct_en;
  output wire [MRT_LSTATE_W-1:0] sts_state;
  output wire sts_width8;
  output wire sts_kept;
  output wire sts_null_ok;
  output wire [MRT_STATUS_EB_FILL_W-1:0] sts_eb_fill;
  output wire [MRT_PHYS_LANES-1:0] sts_rx_lanes;
  output wire [MRT_PHYS_LANES-1:0] sts_tx_lanes;
  output wire [MRT_HOP_COUNTERS-1:0] evt_hop;
  output wire [MRT_CORRECTED_W-1:0] evt_corrected;
  output wire [MRT_PHYS_LANES-1:0] evt_lane_fix;
  output wire evt_lane_add;
  output wire [CSR_LANE_ERR_BUS_W-1:0] evt_lane_errors;
  output wire evt_dropped_both;
  output wire evt_nullified;
  output wire evt_ct_good;
  output wire evt_ct_null;
  output wire [MRT_PORT_IRQ_W-1:0] evt_irq;
  output wire err_valid;
  output wire [MRT_ERRLOG_CODE_W-1:0] err_code;
  output wire [MRT_ERRLOG_DETAIL_W-1:0] err_detail;

  // receive front end
  wire [   MRT_LANE_MODE_W-1:0] trn_rx_mode;
  wire                          trn_rx_width8;
  wire [    MRT_LANE_MAP_W-1:0] trn_rx_map;
  wire                          trn_rx_test_start;
  wire [    MRT_PHYS_LANES-1:0] rxln_lane_locked;
  wire [ MRT_LANE_ID_BUS_W-1:0] rxln_lane_id;
  wire                          rxln_test_done;
  wire [    MRT_PHYS_LANES-1:0] rxln_lane_good;
  wire [CSR_LANE_ERR_BUS_W-1:0] rxln_lane_errors;
  wire                          rxln_deskewed;
  wire                          rxln_active;
  wire                          rxln_align_lost;
  wire                          rxln_rx_reset;
  wire                          rxeb_wr_valid;
  wire [         MRT_TAG_W-1:0] rxeb_wr_tag;
  wire [        MRT_BEAT_W-1:0] rxeb_wr_data;

  mrt_rxln u_rxln (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_clk           (rx_clk),
      .rx_rst_n         (rx_rst_n),
      .rxln_rx_data     (rx_data),
      .trn_rx_mode      (trn_rx_mode),
      .trn_rx_width8    (trn_rx_width8),
      .trn_rx_map       (trn_rx_map),
      .trn_rx_test_start(trn_rx_test_start),
      .rxln_lane_locked (rxln_lane_locked),
      .rxln_lane_id     (rxln_lane_id),
      .rxln_test_done   (rxln_test_done),
      .rxln_lane_good   (rxln_lane_good),
      .rxln_lane_errors (rxln_lane_errors),
      .rxln_deskewed    (rxln_deskewed),
      .rxln_active      (rxln_active),
      .rxln_align_lost  (rxln_align_lost),
      .rxln_rx_reset    (rxln_rx_reset),
      .rxeb_wr_valid    (rxeb_wr_valid),
      .rxeb_wr_tag      (rxeb_wr_tag),
      .rxeb_wr_data     (rxeb_wr_data)
  );

  // elastic buffer
  wire trn_active;
  wire trn_width8;
  wire rxeb_underflow;
  wire rxeb_overflow;
  wire rxeb_skip_deleted;
  wire rxeb_skip_inserted;
  wire rxeb_rd_valid;
  wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  wire [MRT_BEAT_W-1:0] rxeb_rd_data;

  mrt_rxeb #(
      .EB_DEPTH(EB_DEPTH)
  ) u_rxeb (
      .rx_clk            (rx_clk),
      .rx_rst_n          (rx_rst_n),
      .rxeb_wr_valid     (rxeb_wr_valid),
      .rxeb_wr_tag       (rxeb_wr_tag),
      .rxeb_wr_data      (rxeb_wr_data),
      .clk               (clk),
      .rst_n             (rst_n),
      .rxeb_rd_enable    (trn_active),
      .rxeb_rd_half      (trn_width8),
      .rxeb_rd_valid     (rxeb_rd_valid),
      .rxeb_rd_tag       (rxeb_rd_tag),
      .rxeb_rd_data      (rxeb_rd_data),
      .rxeb_underflow    (rxeb_underflow),
      .rxeb_overflow     (rxeb_overflow),
      .rxeb_skip_deleted (rxeb_skip_deleted),
      .rxeb_skip_inserted(rxeb_skip_inserted),
      .rxeb_fill         (sts_eb_fill)
  );

  // receive beat stream, tag from the closing beat gate
  assign port_rx_valid = rxeb_rd_valid;
  assign port_rx_data  = rxeb_rd_data;

  // syndromes, verdict and correction
  wire                       fdec_verdict_valid;
  wire                       fdec_clean;
  wire                       fdec_fixable;
  /* verilator lint_off UNUSEDSIGNAL */  // the correction path takes them inside mrt_fdec
  wire [      MRT_SYN_W-1:0] fdec_syndromes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       fdec_fix_valid;
  wire [      MRT_FIX_W-1:0] fdec_fix_bytes;
  wire [      MRT_FIX_W-1:0] fdec_fix_values;
  wire [MRT_FIX_COUNT_W-1:0] fdec_fix_count;

  mrt_fdec u_fdec (
      .clk               (clk),
      .rst_n             (rst_n),
      .rxeb_rd_valid     (port_rx_valid),
      .rxeb_rd_tag       (port_rx_tag),
      .rxeb_rd_data      (port_rx_data),
      .fdec_verdict_valid(fdec_verdict_valid),
      .fdec_clean        (fdec_clean),
      .fdec_fixable      (fdec_fixable),
      .fdec_syndromes    (fdec_syndromes),
      .fdec_fix_valid    (fdec_fix_valid),
      .fdec_fix_bytes    (fdec_fix_bytes),
      .fdec_fix_values   (fdec_fix_values),
      .fdec_fix_count    (fdec_fix_count)
  );

  // link receive
  wire                         trn_hop_clear;
  wire [        MRT_SEQ_W-1:0] lrx_ack_seq;
  wire                         lrx_nak_req;
  wire                         lrx_nak_state;
  wire                         txs_nak_sent;
  wire                         lrx_cr_valid;
  wire [      MRT_STACK_W-1:0] lrx_cr_stack;
  wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count;
  wire                         lrx_rxack_valid;
  wire [        MRT_SEQ_W-1:0] lrx_rxack_seq;
  wire                         lrx_rxack_nak;
  wire                         lrx_timeout;
  wire                         lrx_good_flit;
  wire                         lrx_progress;
  wire                         lrx_commit_progress;
  wire                         lrx_nak_sent;
  wire                         lrx_err_crc;
  wire                         lrx_err_uncorrectable;
  wire                         lrx_err_gap;
  wire                         lrx_err_no_credit;
  wire                         lrx_err_type;
  wire                         lrx_err_stack;
  wire                         lrx_err_credit;
  wire                         lrx_err_nop_seq;
  wire                         lrx_err_framing;
  wire                         lrx_duplicate;
  wire [        MRT_HDR_W-1:0] lrx_err_hdr;
  wire                         lrx_fix_lane_valid;
  wire [  MRT_BEAT_LANE_W-1:0] lrx_fix_lane;
  wire                         rply_outstanding;
  wire                         rply_progress;

  mrt_lrx #(
      .NUM_STACKS(NUM_STACKS)
  ) u_lrx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lrx_enable           (trn_active),
      .lrx_clear            (trn_hop_clear),
      .rxeb_rd_valid        (port_rx_valid),
      .rxeb_rd_tag          (port_rx_tag),
      .rxeb_rd_data         (port_rx_data),
      .fdec_verdict_valid   (fdec_verdict_valid),
      .fdec_clean           (fdec_clean),
      .fdec_fixable         (fdec_fixable),
      .fdec_fix_valid       (fdec_fix_valid),
      .fdec_fix_bytes       (fdec_fix_bytes),
      .fdec_fix_values      (fdec_fix_values),
      .fdec_fix_count       (fdec_fix_count),
      .lrx_commit_valid     (lrx_commit_valid),
      .lrx_commit_keep      (lrx_commit_keep),
      .lrx_commit_stack     (lrx_commit_stack),
      .lrx_commit_fix       (lrx_commit_fix),
      .lrx_commit_fix_bytes (lrx_commit_fix_bytes),
      .lrx_commit_fix_values(lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (lrx_commit_fix_hdr),
      .sfb_credit_ok        (rxbuf_credit_ok),
      .sfb_commit_done      (rxbuf_commit_done),
      .lrx_ack_seq          (lrx_ack_seq),
      .lrx_nak_req          (lrx_nak_req),
      .lrx_nak_state        (lrx_nak_state),
      .txs_nak_sent         (txs_nak_sent),
      .lrx_cr_valid         (lrx_cr_valid),
      .lrx_cr_stack         (lrx_cr_stack),
      .lrx_cr_count         (lrx_cr_count),
      .lrx_rxack_valid      (lrx_rxack_valid),
      .lrx_rxack_seq        (lrx_rxack_seq),
      .lrx_rxack_nak        (lrx_rxack_nak),
      .cfg_replay_timeout   (cfg_replay_timeout),
      .rply_outstanding     (rply_outstanding),
      .rply_progress        (rply_progress),
      .lrx_timeout          (lrx_timeout),
      .lrx_good_flit        (lrx_good_flit),
      .lrx_progress         (lrx_progress),
      .lrx_commit_progress  (lrx_commit_progress),
      .lrx_nak_sent         (lrx_nak_sent),
      .lrx_err_crc          (lrx_err_crc),
      .lrx_err_uncorrectable(lrx_err_uncorrectable),
      .lrx_err_gap          (lrx_err_gap),
      .lrx_err_no_credit    (lrx_err_no_credit),
      .lrx_err_type         (lrx_err_type),
      .lrx_err_stack        (lrx_err_stack),
      .lrx_err_credit       (lrx_err_credit),
      .lrx_err_nop_seq      (lrx_err_nop_seq),
      .lrx_err_framing      (lrx_err_framing),
      .lrx_duplicate        (lrx_duplicate),
      .lrx_nullified        (evt_nullified),
      .lrx_err_hdr          (lrx_err_hdr),
      .lrx_corrected_count  (evt_corrected),
      .lrx_fix_lane_valid   (lrx_fix_lane_valid),
      .lrx_fix_lane         (lrx_fix_lane),
      .lrx_hold_valid       (lrx_hold_valid),
      .lrx_hold_stack       (lrx_hold_stack)
  );

  // replay ring
  wire                   txs_push_valid;
  wire [    ENTRY_W-1:0] txs_push_entry;
  wire [MRT_STACK_W-1:0] txs_push_stack;
  wire [  MRT_SEQ_W-1:0] rply_next_seq;
  wire                   rply_full;
  wire                   rply_replay_valid;
  wire [    ENTRY_W-1:0] rply_replay_entry;
  wire [MRT_STACK_W-1:0] rply_replay_stack;
  wire [  MRT_SEQ_W-1:0] rply_replay_seq;
  wire                   txs_replay_pop;
  wire                   txs_rewind;
  wire                   rply_replay_start;
  wire                   trn_link_down;
  wire                   rply_dropped;
  wire                   rply_nak_rcvd;
  wire                   rply_proto_err;
  wire                   rply_empty;
  wire [    ENTRY_W-1:0] rply_oldest_entry;
  wire [  MRT_SEQ_W-1:0] rply_oldest_seq;

  mrt_rply #(
      .RPLY_DEPTH(RPLY_DEPTH),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_rply (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_push_valid   (txs_push_valid),
      .txs_push_entry   (txs_push_entry),
      .txs_push_stack   (txs_push_stack),
      .rply_next_seq    (rply_next_seq),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (rply_replay_seq),
      .txs_replay_pop   (txs_replay_pop),
      .txs_rewind       (txs_rewind),
      .rply_replay_start(rply_replay_start),
      .rply_free_valid  (rply_free_valid),
      .rply_free_entry  (rply_free_entry),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_seq    (lrx_rxack_seq),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (lrx_timeout),
      .rply_outstanding (rply_outstanding),
      .rply_progress    (rply_progress),
      .rply_clear       (trn_hop_clear),
      .rply_flush       (trn_link_down),
      .rply_dropped     (rply_dropped),
      .rply_nak_rcvd    (rply_nak_rcvd),
      .rply_proto_err   (rply_proto_err),
      .rply_empty       (rply_empty),
      .rply_oldest_entry(rply_oldest_entry),
      .rply_oldest_seq  (rply_oldest_seq)
  );

  // transmit scheduler
  wire                      ftx_beat_ready;
  wire [  MRT_TXKIND_W-1:0] txs_beat_kind;
  wire [MRT_BEAT_IDX_W-1:0] txs_beat_idx;
  wire [    MRT_BEAT_W-1:0] txs_beat_data;
  wire                      txs_ev_flit;
  /* verilator lint_off UNUSEDSIGNAL */  // no register counts these
  wire                      txs_ev_nop;
  wire                      txs_ev_replay;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      txs_ev_ct_good;
  wire                      txs_ev_ct_null;

  mrt_txs #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_txs (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_enable       (trn_active),
      .txs_clear        (trn_hop_clear),
      .txs_width8       (trn_width8),
      .cfg_skip_interval(cfg_skip_interval),
      .cfg_drr_quantum  (cfg_drr_quantum),
      .lrx_ack_seq      (lrx_ack_seq),
      .lrx_nak_req      (lrx_nak_req),
      .txs_nak_sent     (txs_nak_sent),
      .lrx_cr_valid     (lrx_cr_valid),
      .lrx_cr_stack     (lrx_cr_stack),
      .lrx_cr_count     (lrx_cr_count),
      .lrx_rxack_valid  (lrx_rxack_valid),
      .lrx_rxack_nak    (lrx_rxack_nak),
      .lrx_timeout      (lrx_timeout),
      .txs_cr_count     (rxbuf_cr_count),
      .cfg_ct_en        (cfg_ct_en),
      .trn_nbr_null_ok  (sts_null_ok),
      .trn_far_width8   (txbuf_width8),
      .lrx_hold_valid   (txbuf_hold_valid),
      .lrx_hold_stack   (txbuf_hold_stack),
      .sfb_q_valid      (txbuf_q_valid),
      .sfb_q_head       (txbuf_q_head),
      .txs_q_pop        (txs_q_pop),
      .txs_q_stack      (txs_q_stack),
      .txs_rd_valid     (txs_rd_valid),
      .txs_rd_entry     (txs_rd_entry),
      .sfb_rd_ready     (txbuf_rd_ready),
      .sfb_rd_valid     (txbuf_rd_valid),
      .sfb_rd_idx       (txbuf_rd_idx),
      .sfb_rd_data      (txbuf_rd_data),
      .txs_ct_want      (txs_ct_want),
      .txs_ct_good      (txs_ct_good),
      .sfb_ct_valid     (txbuf_ct_valid),
      .sfb_ct_first     (txbuf_ct_first),
      .sfb_ct_decided   (txbuf_ct_decided),
      .sfb_ct_clean     (txbuf_ct_clean),
      .sfb_ct_entry     (txbuf_ct_entry),
      .txs_push_valid   (txs_push_valid),
      .txs_push_entry   (txs_push_entry),
      .txs_push_stack   (txs_push_stack),
      .rply_next_seq    (rply_next_seq),
      .rply_full        (rply_full),
      .rply_replay_valid(rply_replay_valid),
      .rply_replay_entry(rply_replay_entry),
      .rply_replay_stack(rply_replay_stack),
      .rply_replay_seq  (rply_replay_seq),
      .txs_replay_pop   (txs_replay_pop),
      .rply_replay_start(rply_replay_start),
      .txs_rewind       (txs_rewind),
      .ftx_beat_ready   (ftx_beat_ready),
      .txs_beat_kind    (txs_beat_kind),
      .txs_beat_idx     (txs_beat_idx),
      .txs_beat_data    (txs_beat_data),
      .txs_ev_flit      (txs_ev_flit),
      .txs_ev_nop       (txs_ev_nop),
      .txs_ev_replay    (txs_ev_replay),
      .txs_ev_ct_good   (txs_ev_ct_good),
      .txs_ev_ct_null   (txs_ev_ct_null)
  );

  // transmit back end
  wire [MRT_LANE_MODE_W-1:0] trn_tx_mode;
  wire [ MRT_PHYS_LANES-1:0] trn_tx_lanes;
  wire                       trn_tx_width8;
  wire [ MRT_LANE_MAP_W-1:0] trn_tx_map;
  /* verilator lint_off UNUSEDSIGNAL */  // training switches modes without it
  wire                       ftx_ts_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       ftx_data_active;

  mrt_ftx u_ftx (
      .clk            (clk),
      .rst_n          (rst_n),
      .trn_tx_mode    (trn_tx_mode),
      .trn_tx_lanes   (trn_tx_lanes),
      .trn_tx_width8  (trn_tx_width8),
      .trn_tx_map     (trn_tx_map),
      .ftx_beat_ready (ftx_beat_ready),
      .txs_beat_kind  (txs_beat_kind),
      .txs_beat_idx   (txs_beat_idx),
      .txs_beat_data  (txs_beat_data),
      .ftx_tx_data    (tx_data),
      .ftx_tx_idle    (tx_idle),
      .ftx_ts_end     (ftx_ts_end),
      .ftx_data_active(ftx_data_active)
  );

  // link training
  wire                       trn_sb_tx_valid;
  wire [MRT_SB_CLIENT_W-1:0] trn_sb_tx_msg;
  wire                       sb_trn_tx_ready;
  wire                       sb_trn_rx_valid;
  wire [MRT_SB_CLIENT_W-1:0] sb_trn_rx_msg;
  wire                       trn_retrain_start;
  wire                       trn_lane_loss;
  wire                       trn_fatal;
  wire                       trn_lanes_capture;
  wire [MRT_LINK_EVENTS-1:0] trn_err_event;
  wire                       port_trn_progress;

  assign trn_err_event = {lrx_timeout, rply_nak_rcvd, lrx_nak_sent};

  mrt_trn u_trn (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_trn_enable       (cfg_en),
      .csr_trn_retrain      (cfg_retrain),
      .csr_trn_err_limit    (cfg_err_limit),
      .csr_trn_retrain_limit(cfg_retrain_limit),
      .csr_trn_idle_limit   (cfg_idle_limit),
      .lpc_trn_sleep        (lp_sleep),
      .lpc_trn_wake         (lp_wake),
      .rx_detect            (rx_detect),
      .trn_err_event        (trn_err_event),
      .trn_progress         (port_trn_progress),
      .trn_good_flit        (lrx_good_flit),
      .trn_rx_mode          (trn_rx_mode),
      .trn_rx_width8        (trn_rx_width8),
      .trn_rx_map           (trn_rx_map),
      .trn_rx_test_start    (trn_rx_test_start),
      .rxln_lane_locked     (rxln_lane_locked),
      .rxln_lane_id         (rxln_lane_id),
      .rxln_test_done       (rxln_test_done),
      .rxln_lane_good       (rxln_lane_good),
      .rxln_deskewed        (rxln_deskewed),
      .rxln_active          (rxln_active),
      .rxln_align_lost      (rxln_align_lost),
      .rxln_rx_reset        (rxln_rx_reset),
      .trn_tx_mode          (trn_tx_mode),
      .trn_tx_lanes         (trn_tx_lanes),
      .trn_tx_width8        (trn_tx_width8),
      .trn_tx_map           (trn_tx_map),
      .ftx_data_active      (ftx_data_active),
      .trn_sb_tx_valid      (trn_sb_tx_valid),
      .trn_sb_tx_msg        (trn_sb_tx_msg),
      .sb_trn_tx_ready      (sb_trn_tx_ready),
      .sb_trn_rx_valid      (sb_trn_rx_valid),
      .sb_trn_rx_msg        (sb_trn_rx_msg),
      .trn_state            (sts_state),
      .trn_active           (trn_active),
      .trn_width8           (trn_width8),
      .trn_kept             (sts_kept),
      .trn_nbr_null_ok      (sts_null_ok),
      .trn_rx_lanes         (sts_rx_lanes),
      .trn_lanes_capture    (trn_lanes_capture),
      .trn_hop_clear        (trn_hop_clear),
      .trn_retrain_start    (trn_retrain_start),
      .trn_lane_loss        (trn_lane_loss),
      .trn_link_down        (trn_link_down),
      .trn_fatal            (trn_fatal)
  );

  // training client of the sideband, shared with LP messages
  wire                       port_trn_tx_valid;
  wire [MRT_SB_CLIENT_W-1:0] port_trn_tx_msg;
  wire                       port_trn_tx_ready;

  // sideband
  wire                       sb_err;

  mrt_sb u_sb (
      .clk            (clk),
      .rst_n          (rst_n),
      .sb_tx_clk      (sb_tx_clk),
      .sb_tx_data     (sb_tx_data),
      .sb_rx_clk      (sb_rx_clk),
      .sb_rx_data     (sb_rx_data),
      .trn_sb_tx_valid(port_trn_tx_valid),
      .trn_sb_tx_msg  (port_trn_tx_msg),
      .sb_trn_tx_ready(port_trn_tx_ready),
      .sb_trn_rx_valid(sb_trn_rx_valid),
      .sb_trn_rx_msg  (sb_trn_rx_msg),
      .csr_sb_tx_valid(csr_sb_tx_valid),
      .csr_sb_tx_msg  (csr_sb_tx_msg),
      .sb_csr_tx_ready(sb_csr_tx_ready),
      .sb_csr_rx_valid(sb_csr_rx_valid),
      .sb_csr_rx_msg  (sb_csr_rx_msg),
      .fwd_sb_tx_valid(fwd_sb_tx_valid),
      .fwd_sb_tx_msg  (fwd_sb_tx_msg),
      .sb_fwd_tx_ready(sb_fwd_tx_ready),
      .sb_fwd_rx_valid(sb_fwd_rx_valid),
      .sb_fwd_rx_msg  (sb_fwd_rx_msg),
      .fwd_sb_rx_ready(fwd_sb_rx_ready),
      .sb_err         (sb_err)
  );

  // hop state clear and flush
  assign port_rxbuf_clear = trn_hop_clear;
  assign port_txbuf_flush = trn_link_down;

  // status
  assign sts_width8       = trn_width8;
  assign sts_tx_lanes     = trn_tx_lanes;

  // only a lane test whose result training takes is counted
  assign evt_lane_add     = trn_lanes_capture;
  assign evt_lane_errors  = rxln_lane_errors;

  assign evt_ct_good      = txs_ev_ct_good;
  assign evt_ct_null      = txs_ev_ct_null;

  // beat gate, sideband client sharing and event merge
  mrt_port_glue #(
      .SFB_DEPTH(SFB_DEPTH)
  ) u_glue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trn_active           (trn_active),
      .rxeb_rd_valid        (rxeb_rd_valid),
      .rxeb_rd_tag          (rxeb_rd_tag),
      .port_rx_tag          (port_rx_tag),
      .lp_tx_valid          (lp_tx_valid),
      .lp_tx_kind           (lp_tx_kind),
      .lp_tx_ready          (lp_tx_ready),
      .trn_sb_tx_valid      (trn_sb_tx_valid),
      .trn_sb_tx_msg        (trn_sb_tx_msg),
      .sb_trn_tx_ready      (sb_trn_tx_ready),
      .port_trn_tx_valid    (port_trn_tx_valid),
      .port_trn_tx_msg      (port_trn_tx_msg),
      .port_trn_tx_ready    (port_trn_tx_ready),
      .sb_trn_rx_valid      (sb_trn_rx_valid),
      .sb_trn_rx_msg        (sb_trn_rx_msg),
      .lp_rx_valid          (lp_rx_valid),
      .lp_rx_kind           (lp_rx_kind),
      .lrx_commit_valid     (lrx_commit_valid),
      .lrx_commit_keep      (lrx_commit_keep),
      .lp_commit            (lp_commit),
      .rply_progress        (rply_progress),
      .lrx_commit_progress  (lrx_commit_progress),
      .port_trn_progress    (port_trn_progress),
      .rply_empty           (rply_empty),
      .lrx_nak_state        (lrx_nak_state),
      .port_idle            (port_idle),
      .txbuf_dropped        (txbuf_dropped),
      .rply_dropped         (rply_dropped),
      .rxeb_overflow        (rxeb_overflow),
      .rxeb_underflow       (rxeb_underflow),
      .rxeb_skip_inserted   (rxeb_skip_inserted),
      .rxeb_skip_deleted    (rxeb_skip_deleted),
      .txs_ev_flit          (txs_ev_flit),
      .lrx_progress         (lrx_progress),
      .lrx_duplicate        (lrx_duplicate),
      .lrx_timeout          (lrx_timeout),
      .lrx_nak_sent         (lrx_nak_sent),
      .lrx_err_crc          (lrx_err_crc),
      .lrx_err_uncorrectable(lrx_err_uncorrectable),
      .lrx_err_gap          (lrx_err_gap),
      .lrx_err_no_credit    (lrx_err_no_credit),
      .lrx_err_type         (lrx_err_type),
      .lrx_err_stack        (lrx_err_stack),
      .lrx_err_credit       (lrx_err_credit),
      .lrx_err_nop_seq      (lrx_err_nop_seq),
      .lrx_err_framing      (lrx_err_framing),
      .lrx_err_hdr          (lrx_err_hdr),
      .rply_replay_start    (rply_replay_start),
      .rply_nak_rcvd        (rply_nak_rcvd),
      .rply_proto_err       (rply_proto_err),
      .rply_oldest_entry    (rply_oldest_entry),
      .rply_oldest_seq      (rply_oldest_seq),
      .trn_retrain_start    (trn_retrain_start),
      .trn_lane_loss        (trn_lane_loss),
      .trn_link_down        (trn_link_down),
      .trn_fatal            (trn_fatal),
      .sb_err               (sb_err),
      .trn_rx_width8        (trn_rx_width8),
      .trn_rx_map           (trn_rx_map),
      .lrx_fix_lane_valid   (lrx_fix_lane_valid),
      .lrx_fix_lane         (lrx_fix_lane),
      .evt_hop              (evt_hop),
      .evt_dropped_both     (evt_dropped_both),
      .evt_lane_fix         (evt_lane_fix),
      .evt_irq              (evt_irq),
      .err_valid            (err_valid),
      .err_code             (err_code),
      .err_detail           (err_detail)
  );

endmodule
