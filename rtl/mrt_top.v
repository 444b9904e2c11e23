// Meuse-RT top level: two ports, a store-and-forward buffer per direction and the
// register block. Each port's receive side fills the buffer of its direction and
// the other port's transmit side drains it, so all cross wiring between the two
// hops is here. Each clock domain's reset is synchronized here, once.
module mrt_top #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH  = 64,
    parameter RPLY_DEPTH = 64,
    parameter EB_DEPTH   = 8
) (
    clk,
    rst_n,
    a_rx_clk,
    a_rx_rst_n,
    a_rx_data,
    a_rx_detect,
    a_tx_data,
    a_tx_idle,
    a_sb_tx_clk,
    a_sb_tx_data,
    a_sb_rx_clk,
    a_sb_rx_data,
    b_rx_clk,
    b_rx_rst_n,
    b_rx_data,
    b_rx_detect,
    b_tx_data,
    b_tx_idle,
    b_sb_tx_clk,
    b_sb_tx_data,
    b_sb_rx_clk,
    b_sb_rx_data,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  `include "mrt_sb_defs.vh"

  localparam ENTRY_W = $clog2(SFB_DEPTH);
  localparam LANE_ERR_W = MRT_PHYS_LANES * MRT_LANE_ERRORS_W;
  localparam QUANTUM_W = NUM_STACKS * MRT_STACK_FIELD_W;
  localparam APB_STRB_W = MRT_REG_W / 8;
  localparam APB_PROT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire a_rx_clk;
  input wire a_rx_rst_n;
  input wire [MRT_PHY_W-1:0] a_rx_data;
  input wire [MRT_PHYS_LANES-1:0] a_rx_detect;
  output wire [MRT_PHY_W-1:0] a_tx_data;
  output wire [MRT_PHYS_LANES-1:0] a_tx_idle;
  output wire a_sb_tx_clk;
  output wire a_sb_tx_data;
  input wire a_sb_rx_clk;
  input wire a_sb_rx_data;
  input wire b_rx_clk;
  input wire b_rx_rst_n;
  input wire [MRT_PHY_W-1:0] b_rx_data;
  input wire [MRT_PHYS_LANES-1:0] b_rx_detect;
  output wire [MRT_PHY_W-1:0] b_tx_data;
  output wire [MRT_PHYS_LANES-1:0] b_tx_idle;
  output wire b_sb_tx_clk;
  output wire b_sb_tx_data;
  input wire b_sb_rx_clk;
  input wire b_sb_rx_data;
  input wire [MRT_REG_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [MRT_REG_W-1:0] pwdata;
  input wire [APB_STRB_W-1:0] pstrb;
  input wire [APB_PROT_W-1:0] pprot;
  output wire [MRT_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // reset synchronizers
  wire core_rst_n;
  wire a_rx_core_rst_n;
  wire b_rx_core_rst_n;

  mrt_rst_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  mrt_rst_sync u_a_rx_rst (
      .clk      (a_rx_clk),
      .rst_n_in (a_rx_rst_n),
      .rst_n_out(a_rx_core_rst_n)
  );

  mrt_rst_sync u_b_rx_rst (
      .clk      (b_rx_clk),
      .rst_n_in (b_rx_rst_n),
      .rst_n_out(b_rx_core_rst_n)
  );

  // register block outputs
  wire                            cfg_a_en;
  wire                            cfg_b_en;
  wire                            cfg_lp_en;
  wire [ MRT_SKIP_INTERVAL_W-1:0] cfg_skip_interval;
  wire [MRT_REPLAY_TIMEOUT_W-1:0] cfg_replay_timeout;
  wire [     MRT_ERR_LIMIT_W-1:0] cfg_err_limit;
  wire [ MRT_RETRAIN_LIMIT_W-1:0] cfg_retrain_limit;
  wire [    MRT_IDLE_LIMIT_W-1:0] cfg_idle_limit;
  /* verilator lint_off UNUSEDSIGNAL */  // fields of stacks above NUM_STACKS
  wire [           MRT_REG_W-1:0] cfg_drr_quantum;
  wire [           MRT_REG_W-1:0] cfg_pool_cap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    MRT_LP_TIMEOUT_W-1:0] cfg_lp_timeout;
  wire                            cfg_a_retrain;
  wire                            cfg_b_retrain;
  wire                            cfg_wake;
  wire                            cfg_ct_ab_en;
  wire                            cfg_ct_ba_en;

  // low-power coordination
  wire                            lpc_sleep;
  wire                            lpc_wake;
  wire [     MRT_LP_STATUS_W-1:0] lpc_status;

  // port A
  wire                            a_port_rx_valid;
  wire [           MRT_TAG_W-1:0] a_port_rx_tag;
  wire [          MRT_BEAT_W-1:0] a_port_rx_data;
  wire                            a_lrx_commit_valid;
  wire                            a_lrx_commit_keep;
  wire [         MRT_STACK_W-1:0] a_lrx_commit_stack;
  wire                            a_lrx_commit_fix;
  wire [           MRT_FIX_W-1:0] a_lrx_commit_fix_bytes;
  wire [           MRT_FIX_W-1:0] a_lrx_commit_fix_values;
  wire [           MRT_HDR_W-1:0] a_lrx_commit_fix_hdr;
  wire                            a_lrx_hold_valid;
  wire [         MRT_STACK_W-1:0] a_lrx_hold_stack;
  wire [          NUM_STACKS-1:0] a_rxbuf_credit_ok;
  wire                            a_rxbuf_commit_done;
  wire [NUM_STACKS*MRT_SEQ_W-1:0] a_rxbuf_cr_count;
  wire                            a_port_rxbuf_clear;
  wire [          NUM_STACKS-1:0] a_txbuf_q_valid;
  wire [  NUM_STACKS*ENTRY_W-1:0] a_txbuf_q_head;
  wire                            a_txs_q_pop;
  wire [         MRT_STACK_W-1:0] a_txs_q_stack;
  wire                            a_txs_rd_valid;
  wire [             ENTRY_W-1:0] a_txs_rd_entry;
  wire                            a_txbuf_rd_ready;
  wire                            a_txbuf_rd_valid;
  wire [      MRT_BEAT_IDX_W-1:0] a_txbuf_rd_idx;
  wire [          MRT_BEAT_W-1:0] a_txbuf_rd_data;
  wire                            a_txbuf_ct_valid;
  wire                            a_txbuf_ct_first;
  wire                            a_txbuf_ct_decided;
  wire                            a_txbuf_ct_clean;
  wire [             ENTRY_W-1:0] a_txbuf_ct_entry;
  wire                            a_txs_ct_want;
  wire                            a_txs_ct_good;
  wire                            a_txbuf_dropped;
  wire                            a_rply_free_valid;
  wire [             ENTRY_W-1:0] a_rply_free_entry;
  wire                            a_port_txbuf_flush;
  wire                            a_port_idle;
  wire                            a_lp_rx_valid;
  wire [       MRT_SB_KIND_W-1:0] a_lp_rx_kind;
  wire                            a_lp_tx_valid;
  wire [       MRT_SB_KIND_W-1:0] a_lp_tx_kind;
  wire                            a_lp_tx_ready;
  wire                            a_lp_commit;
  wire                            a_sb_fwd_tx_ready;
  wire                            a_sb_fwd_rx_valid;
  wire [     MRT_SB_CLIENT_W-1:0] a_sb_fwd_rx_msg;
  wire                            a_sb_csr_rx_valid;
  wire [     MRT_SB_CLIENT_W-1:0] a_sb_csr_rx_msg;
  wire                            a_csr_sb_tx_valid;
  wire [     MRT_SB_CLIENT_W-1:0] a_csr_sb_tx_msg;
  wire                            a_sb_csr_tx_ready;
  wire [        MRT_LSTATE_W-1:0] a_sts_state;
  wire                            a_sts_width8;
  wire                            a_sts_kept;
  wire                            a_sts_null_ok;
  wire                            a_evt_nullified;
  wire                            a_evt_ct_good;
  wire                            a_evt_ct_null;
  wire [MRT_STATUS_EB_FILL_W-1:0] a_sts_eb_fill;
  wire [      MRT_PHYS_LANES-1:0] a_sts_rx_lanes;
  wire [      MRT_PHYS_LANES-1:0] a_sts_tx_lanes;
  wire [    MRT_HOP_COUNTERS-1:0] a_evt_hop;
  wire [     MRT_CORRECTED_W-1:0] a_evt_corrected;
  wire [      MRT_PHYS_LANES-1:0] a_evt_lane_fix;
  wire                            a_evt_lane_add;
  wire [          LANE_ERR_W-1:0] a_evt_lane_errors;
  wire                            a_evt_dropped_both;
  wire [      MRT_PORT_IRQ_W-1:0] a_evt_irq;
  wire                            a_err_valid;
  wire [   MRT_ERRLOG_CODE_W-1:0] a_err_code;
  wire [ MRT_ERRLOG_DETAIL_W-1:0] a_err_detail;

  // port B
  wire                            b_port_rx_valid;
  wire [           MRT_TAG_W-1:0] b_port_rx_tag;
  wire [          MRT_BEAT_W-1:0] b_port_rx_data;
  wire                            b_lrx_commit_valid;
  wire                            b_lrx_commit_keep;
  wire [         MRT_STACK_W-1:0] b_lrx_commit_stack;
  wire                            b_lrx_commit_fix;
  wire [           MRT_FIX_W-1:0] b_lrx_commit_fix_bytes;
  wire [           MRT_FIX_W-1:0] b_lrx_commit_fix_values;
  wire [           MRT_HDR_W-1:0] b_lrx_commit_fix_hdr;
  wire                            b_lrx_hold_valid;
  wire [         MRT_STACK_W-1:0] b_lrx_hold_stack;
  wire [          NUM_STACKS-1:0] b_rxbuf_credit_ok;
  wire                            b_rxbuf_commit_done;
  wire [NUM_STACKS*MRT_SEQ_W-1:0] b_rxbuf_cr_count;
  wire                            b_port_rxbuf_clear;
  wire [          NUM_STACKS-1:0] b_txbuf_q_valid;
  wire [  NUM_STACKS*ENTRY_W-1:0] b_txbuf_q_head;
  wire                            b_txs_q_pop;
  wire [         MRT_STACK_W-1:0] b_txs_q_stack;
  wire                            b_txs_rd_valid;
  wire [             ENTRY_W-1:0] b_txs_rd_entry;
  wire                            b_txbuf_rd_ready;
  wire                            b_txbuf_rd_valid;
  wire [      MRT_BEAT_IDX_W-1:0] b_txbuf_rd_idx;
  wire [          MRT_BEAT_W-1:0] b_txbuf_rd_data;
  wire                            b_txbuf_ct_valid;
  wire                            b_txbuf_ct_first;
  wire                            b_txbuf_ct_decided;
  wire                            b_txbuf_ct_clean;
  wire [             ENTRY_W-1:0] b_txbuf_ct_entry;
  wire                            b_txs_ct_want;
  wire                            b_txs_ct_good;
  wire                            b_txbuf_dropped;
  wire                            b_rply_free_valid;
  wire [             ENTRY_W-1:0] b_rply_free_entry;
  wire                            b_port_txbuf_flush;
  wire                            b_port_idle;
  wire                            b_lp_rx_valid;
  wire [       MRT_SB_KIND_W-1:0] b_lp_rx_kind;
  wire                            b_lp_tx_valid;
  wire [       MRT_SB_KIND_W-1:0] b_lp_tx_kind;
  wire                            b_lp_tx_ready;
  wire                            b_lp_commit;
  wire                            b_sb_fwd_tx_ready;
  wire                            b_sb_fwd_rx_valid;
  wire [     MRT_SB_CLIENT_W-1:0] b_sb_fwd_rx_msg;
  wire                            b_sb_csr_rx_valid;
  wire [     MRT_SB_CLIENT_W-1:0] b_sb_csr_rx_msg;
  wire                            b_csr_sb_tx_valid;
  wire [     MRT_SB_CLIENT_W-1:0] b_csr_sb_tx_msg;
  wire                            b_sb_csr_tx_ready;
  wire [        MRT_LSTATE_W-1:0] b_sts_state;
  wire                            b_sts_width8;
  wire                            b_sts_kept;
  wire                            b_sts_null_ok;
  wire                            b_evt_nullified;
  wire                            b_evt_ct_good;
  wire                            b_evt_ct_null;
  wire [MRT_STATUS_EB_FILL_W-1:0] b_sts_eb_fill;
  wire [      MRT_PHYS_LANES-1:0] b_sts_rx_lanes;
  wire [      MRT_PHYS_LANES-1:0] b_sts_tx_lanes;
  wire [    MRT_HOP_COUNTERS-1:0] b_evt_hop;
  wire [     MRT_CORRECTED_W-1:0] b_evt_corrected;
  wire [      MRT_PHYS_LANES-1:0] b_evt_lane_fix;
  wire                            b_evt_lane_add;
  wire [          LANE_ERR_W-1:0] b_evt_lane_errors;
  wire                            b_evt_dropped_both;
  wire [      MRT_PORT_IRQ_W-1:0] b_evt_irq;
  wire                            b_err_valid;
  wire [   MRT_ERRLOG_CODE_W-1:0] b_err_code;
  wire [ MRT_ERRLOG_DETAIL_W-1:0] b_err_detail;

  // ports
  mrt_port #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH),
      .RPLY_DEPTH(RPLY_DEPTH),
      .EB_DEPTH  (EB_DEPTH)
  ) u_port_a (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .rx_clk               (a_rx_clk),
      .rx_rst_n             (a_rx_core_rst_n),
      .rx_data              (a_rx_data),
      .rx_detect            (a_rx_detect),
      .tx_data              (a_tx_data),
      .tx_idle              (a_tx_idle),
      .sb_tx_clk            (a_sb_tx_clk),
      .sb_tx_data           (a_sb_tx_data),
      .sb_rx_clk            (a_sb_rx_clk),
      .sb_rx_data           (a_sb_rx_data),
      .port_rx_valid        (a_port_rx_valid),
      .port_rx_tag          (a_port_rx_tag),
      .port_rx_data         (a_port_rx_data),
      .lrx_commit_valid     (a_lrx_commit_valid),
      .lrx_commit_keep      (a_lrx_commit_keep),
      .lrx_commit_stack     (a_lrx_commit_stack),
      .lrx_commit_fix       (a_lrx_commit_fix),
      .lrx_commit_fix_bytes (a_lrx_commit_fix_bytes),
      .lrx_commit_fix_values(a_lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (a_lrx_commit_fix_hdr),
      .lrx_hold_valid       (a_lrx_hold_valid),
      .lrx_hold_stack       (a_lrx_hold_stack),
      .rxbuf_credit_ok      (a_rxbuf_credit_ok),
      .rxbuf_commit_done    (a_rxbuf_commit_done),
      .rxbuf_cr_count       (a_rxbuf_cr_count),
      .port_rxbuf_clear     (a_port_rxbuf_clear),
      .txbuf_q_valid        (a_txbuf_q_valid),
      .txbuf_q_head         (a_txbuf_q_head),
      .txbuf_hold_valid     (b_lrx_hold_valid),
      .txbuf_hold_stack     (b_lrx_hold_stack),
      .txbuf_width8         (b_sts_width8),
      .txs_q_pop            (a_txs_q_pop),
      .txs_q_stack          (a_txs_q_stack),
      .txs_rd_valid         (a_txs_rd_valid),
      .txs_rd_entry         (a_txs_rd_entry),
      .txbuf_rd_ready       (a_txbuf_rd_ready),
      .txbuf_rd_valid       (a_txbuf_rd_valid),
      .txbuf_rd_idx         (a_txbuf_rd_idx),
      .txbuf_rd_data        (a_txbuf_rd_data),
      .txbuf_ct_valid       (a_txbuf_ct_valid),
      .txbuf_ct_first       (a_txbuf_ct_first),
      .txbuf_ct_decided     (a_txbuf_ct_decided),
      .txbuf_ct_clean       (a_txbuf_ct_clean),
      .txbuf_ct_entry       (a_txbuf_ct_entry),
      .txs_ct_want          (a_txs_ct_want),
      .txs_ct_good          (a_txs_ct_good),
      .txbuf_dropped        (a_txbuf_dropped),
      .rply_free_valid      (a_rply_free_valid),
      .rply_free_entry      (a_rply_free_entry),
      .port_txbuf_flush     (a_port_txbuf_flush),
      .port_idle            (a_port_idle),
      .lp_rx_valid          (a_lp_rx_valid),
      .lp_rx_kind           (a_lp_rx_kind),
      .lp_tx_valid          (a_lp_tx_valid),
      .lp_tx_kind           (a_lp_tx_kind),
      .lp_tx_ready          (a_lp_tx_ready),
      .lp_commit            (a_lp_commit),
      .lp_sleep             (lpc_sleep),
      .lp_wake              (lpc_wake),
      .sb_fwd_tx_ready      (a_sb_fwd_tx_ready),
      .sb_fwd_rx_valid      (a_sb_fwd_rx_valid),
      .sb_fwd_rx_msg        (a_sb_fwd_rx_msg),
      .sb_csr_rx_valid      (a_sb_csr_rx_valid),
      .sb_csr_rx_msg        (a_sb_csr_rx_msg),
      .csr_sb_tx_valid      (a_csr_sb_tx_valid),
      .csr_sb_tx_msg        (a_csr_sb_tx_msg),
      .sb_csr_tx_ready      (a_sb_csr_tx_ready),
      .sts_state            (a_sts_state),
      .sts_width8           (a_sts_width8),
      .sts_kept             (a_sts_kept),
      .sts_null_ok          (a_sts_null_ok),
      .sts_eb_fill          (a_sts_eb_fill),
      .sts_rx_lanes         (a_sts_rx_lanes),
      .sts_tx_lanes         (a_sts_tx_lanes),
      .evt_hop              (a_evt_hop),
      .evt_corrected        (a_evt_corrected),
      .evt_lane_fix         (a_evt_lane_fix),
      .evt_lane_add         (a_evt_lane_add),
      .evt_lane_errors      (a_evt_lane_errors),
      .evt_dropped_both     (a_evt_dropped_both),
      .evt_nullified        (a_evt_nullified),
      .evt_ct_good          (a_evt_ct_good),
      .evt_ct_null          (a_evt_ct_null),
      .evt_irq              (a_evt_irq),
      .err_valid            (a_err_valid),
      .err_code             (a_err_code),
      .err_detail           (a_err_detail),
      .fwd_sb_tx_valid      (b_sb_fwd_rx_valid),
      .fwd_sb_tx_msg        (b_sb_fwd_rx_msg),
      .fwd_sb_rx_ready      (b_sb_fwd_tx_ready),
      .cfg_en               (cfg_a_en),
      .cfg_retrain          (cfg_a_retrain),
      .cfg_err_limit        (cfg_err_limit),
      .cfg_retrain_limit    (cfg_retrain_limit),
      .cfg_idle_limit       (cfg_idle_limit),
      .cfg_replay_timeout   (cfg_replay_timeout),
      .cfg_skip_interval    (cfg_skip_interval),
      .cfg_drr_quantum      (cfg_drr_quantum[QUANTUM_W-1:0]),
      .cfg_ct_en            (cfg_ct_ba_en)
  );

  mrt_port #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH),
      .RPLY_DEPTH(RPLY_DEPTH),
      .EB_DEPTH  (EB_DEPTH)
  ) u_port_b (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .rx_clk               (b_rx_clk),
      .rx_rst_n             (b_rx_core_rst_n),
      .rx_data              (b_rx_data),
      .rx_detect            (b_rx_detect),
      .tx_data              (b_tx_data),
      .tx_idle              (b_tx_idle),
      .sb_tx_clk            (b_sb_tx_clk),
      .sb_tx_data           (b_sb_tx_data),
      .sb_rx_clk            (b_sb_rx_clk),
      .sb_rx_data           (b_sb_rx_data),
      .port_rx_valid        (b_port_rx_valid),
      .port_rx_tag          (b_port_rx_tag),
      .port_rx_data         (b_port_rx_data),
      .lrx_commit_valid     (b_lrx_commit_valid),
      .lrx_commit_keep      (b_lrx_commit_keep),
      .lrx_commit_stack     (b_lrx_commit_stack),
      .lrx_commit_fix       (b_lrx_commit_fix),
      .lrx_commit_fix_bytes (b_lrx_commit_fix_bytes),
      .lrx_commit_fix_values(b_lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (b_lrx_commit_fix_hdr),
      .lrx_hold_valid       (b_lrx_hold_valid),
      .lrx_hold_stack       (b_lrx_hold_stack),
      .rxbuf_credit_ok      (b_rxbuf_credit_ok),
      .rxbuf_commit_done    (b_rxbuf_commit_done),
      .rxbuf_cr_count       (b_rxbuf_cr_count),
      .port_rxbuf_clear     (b_port_rxbuf_clear),
      .txbuf_q_valid        (b_txbuf_q_valid),
      .txbuf_q_head         (b_txbuf_q_head),
      .txbuf_hold_valid     (a_lrx_hold_valid),
      .txbuf_hold_stack     (a_lrx_hold_stack),
      .txbuf_width8         (a_sts_width8),
      .txs_q_pop            (b_txs_q_pop),
      .txs_q_stack          (b_txs_q_stack),
      .txs_rd_valid         (b_txs_rd_valid),
      .txs_rd_entry         (b_txs_rd_entry),
      .txbuf_rd_ready       (b_txbuf_rd_ready),
      .txbuf_rd_valid       (b_txbuf_rd_valid),
      .txbuf_rd_idx         (b_txbuf_rd_idx),
      .txbuf_rd_data        (b_txbuf_rd_data),
      .txbuf_ct_valid       (b_txbuf_ct_valid),
      .txbuf_ct_first       (b_txbuf_ct_first),
      .txbuf_ct_decided     (b_txbuf_ct_decided),
      .txbuf_ct_clean       (b_txbuf_ct_clean),
      .txbuf_ct_entry       (b_txbuf_ct_entry),
      .txs_ct_want          (b_txs_ct_want),
      .txs_ct_good          (b_txs_ct_good),
      .txbuf_dropped        (b_txbuf_dropped),
      .rply_free_valid      (b_rply_free_valid),
      .rply_free_entry      (b_rply_free_entry),
      .port_txbuf_flush     (b_port_txbuf_flush),
      .port_idle            (b_port_idle),
      .lp_rx_valid          (b_lp_rx_valid),
      .lp_rx_kind           (b_lp_rx_kind),
      .lp_tx_valid          (b_lp_tx_valid),
      .lp_tx_kind           (b_lp_tx_kind),
      .lp_tx_ready          (b_lp_tx_ready),
      .lp_commit            (b_lp_commit),
      .lp_sleep             (lpc_sleep),
      .lp_wake              (lpc_wake),
      .sb_fwd_tx_ready      (b_sb_fwd_tx_ready),
      .sb_fwd_rx_valid      (b_sb_fwd_rx_valid),
      .sb_fwd_rx_msg        (b_sb_fwd_rx_msg),
      .sb_csr_rx_valid      (b_sb_csr_rx_valid),
      .sb_csr_rx_msg        (b_sb_csr_rx_msg),
      .csr_sb_tx_valid      (b_csr_sb_tx_valid),
      .csr_sb_tx_msg        (b_csr_sb_tx_msg),
      .sb_csr_tx_ready      (b_sb_csr_tx_ready),
      .sts_state            (b_sts_state),
      .sts_width8           (b_sts_width8),
      .sts_kept             (b_sts_kept),
      .sts_null_ok          (b_sts_null_ok),
      .sts_eb_fill          (b_sts_eb_fill),
      .sts_rx_lanes         (b_sts_rx_lanes),
      .sts_tx_lanes         (b_sts_tx_lanes),
      .evt_hop              (b_evt_hop),
      .evt_corrected        (b_evt_corrected),
      .evt_lane_fix         (b_evt_lane_fix),
      .evt_lane_add         (b_evt_lane_add),
      .evt_lane_errors      (b_evt_lane_errors),
      .evt_dropped_both     (b_evt_dropped_both),
      .evt_nullified        (b_evt_nullified),
      .evt_ct_good          (b_evt_ct_good),
      .evt_ct_null          (b_evt_ct_null),
      .evt_irq              (b_evt_irq),
      .err_valid            (b_err_valid),
      .err_code             (b_err_code),
      .err_detail           (b_err_detail),
      .fwd_sb_tx_valid      (a_sb_fwd_rx_valid),
      .fwd_sb_tx_msg        (a_sb_fwd_rx_msg),
      .fwd_sb_rx_ready      (a_sb_fwd_tx_ready),
      .cfg_en               (cfg_b_en),
      .cfg_retrain          (cfg_b_retrain),
      .cfg_err_limit        (cfg_err_limit),
      .cfg_retrain_limit    (cfg_retrain_limit),
      .cfg_idle_limit       (cfg_idle_limit),
      .cfg_replay_timeout   (cfg_replay_timeout),
      .cfg_skip_interval    (cfg_skip_interval),
      .cfg_drr_quantum      (cfg_drr_quantum[QUANTUM_W-1:0]),
      .cfg_ct_en            (cfg_ct_ab_en)
  );

  // store-and-forward buffers, A to B and B to A
  wire sfb_ab_empty;
  wire sfb_ba_empty;

  mrt_sfb #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_sfb_ab (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .rxeb_rd_valid        (a_port_rx_valid),
      .rxeb_rd_tag          (a_port_rx_tag),
      .rxeb_rd_data         (a_port_rx_data),
      .lrx_commit_valid     (a_lrx_commit_valid),
      .lrx_commit_keep      (a_lrx_commit_keep),
      .lrx_commit_stack     (a_lrx_commit_stack),
      .lrx_commit_fix       (a_lrx_commit_fix),
      .lrx_commit_fix_bytes (a_lrx_commit_fix_bytes),
      .lrx_commit_fix_values(a_lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (a_lrx_commit_fix_hdr),
      .sfb_credit_ok        (a_rxbuf_credit_ok),
      .sfb_commit_done      (a_rxbuf_commit_done),
      .sfb_q_valid          (b_txbuf_q_valid),
      .sfb_q_head           (b_txbuf_q_head),
      .txs_q_pop            (b_txs_q_pop),
      .txs_q_stack          (b_txs_q_stack),
      .txs_rd_valid         (b_txs_rd_valid),
      .txs_rd_entry         (b_txs_rd_entry),
      .sfb_rd_ready         (b_txbuf_rd_ready),
      .sfb_rd_valid         (b_txbuf_rd_valid),
      .sfb_rd_idx           (b_txbuf_rd_idx),
      .sfb_rd_data          (b_txbuf_rd_data),
      .txs_ct_want          (b_txs_ct_want),
      .txs_ct_good          (b_txs_ct_good),
      .sfb_ct_valid         (b_txbuf_ct_valid),
      .sfb_ct_first         (b_txbuf_ct_first),
      .sfb_ct_decided       (b_txbuf_ct_decided),
      .sfb_ct_clean         (b_txbuf_ct_clean),
      .sfb_ct_entry         (b_txbuf_ct_entry),
      .sfb_cr_count         (a_rxbuf_cr_count),
      .rply_free_valid      (b_rply_free_valid),
      .rply_free_entry      (b_rply_free_entry),
      .cfg_pool_cap         (cfg_pool_cap[QUANTUM_W-1:0]),
      .sfb_clear            (a_port_rxbuf_clear),
      .sfb_flush            (b_port_txbuf_flush),
      .sfb_dropped          (b_txbuf_dropped),
      .sfb_empty            (sfb_ab_empty)
  );

  mrt_sfb #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH)
  ) u_sfb_ba (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .rxeb_rd_valid        (b_port_rx_valid),
      .rxeb_rd_tag          (b_port_rx_tag),
      .rxeb_rd_data         (b_port_rx_data),
      .lrx_commit_valid     (b_lrx_commit_valid),
      .lrx_commit_keep      (b_lrx_commit_keep),
      .lrx_commit_stack     (b_lrx_commit_stack),
      .lrx_commit_fix       (b_lrx_commit_fix),
      .lrx_commit_fix_bytes (b_lrx_commit_fix_bytes),
      .lrx_commit_fix_values(b_lrx_commit_fix_values),
      .lrx_commit_fix_hdr   (b_lrx_commit_fix_hdr),
      .sfb_credit_ok        (b_rxbuf_credit_ok),
      .sfb_commit_done      (b_rxbuf_commit_done),
      .sfb_q_valid          (a_txbuf_q_valid),
      .sfb_q_head           (a_txbuf_q_head),
      .txs_q_pop            (a_txs_q_pop),
      .txs_q_stack          (a_txs_q_stack),
      .txs_rd_valid         (a_txs_rd_valid),
      .txs_rd_entry         (a_txs_rd_entry),
      .sfb_rd_ready         (a_txbuf_rd_ready),
      .sfb_rd_valid         (a_txbuf_rd_valid),
      .sfb_rd_idx           (a_txbuf_rd_idx),
      .sfb_rd_data          (a_txbuf_rd_data),
      .txs_ct_want          (a_txs_ct_want),
      .txs_ct_good          (a_txs_ct_good),
      .sfb_ct_valid         (a_txbuf_ct_valid),
      .sfb_ct_first         (a_txbuf_ct_first),
      .sfb_ct_decided       (a_txbuf_ct_decided),
      .sfb_ct_clean         (a_txbuf_ct_clean),
      .sfb_ct_entry         (a_txbuf_ct_entry),
      .sfb_cr_count         (b_rxbuf_cr_count),
      .rply_free_valid      (a_rply_free_valid),
      .rply_free_entry      (a_rply_free_entry),
      .cfg_pool_cap         (cfg_pool_cap[QUANTUM_W-1:0]),
      .sfb_clear            (b_port_rxbuf_clear),
      .sfb_flush            (a_port_txbuf_flush),
      .sfb_dropped          (a_txbuf_dropped),
      .sfb_empty            (sfb_ba_empty)
  );

  // low-power coordination
  mrt_lpc u_lpc (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .cfg_lp_en     (cfg_lp_en),
      .cfg_lp_timeout(cfg_lp_timeout),
      .cfg_wake      (cfg_wake),
      .a_lp_rx_valid (a_lp_rx_valid),
      .a_lp_rx_kind  (a_lp_rx_kind),
      .a_lp_tx_valid (a_lp_tx_valid),
      .a_lp_tx_kind  (a_lp_tx_kind),
      .a_lp_tx_ready (a_lp_tx_ready),
      .a_commit      (a_lp_commit),
      .a_port_idle   (a_port_idle),
      .a_hop_clear   (a_port_rxbuf_clear),
      .a_state       (a_sts_state),
      .b_lp_rx_valid (b_lp_rx_valid),
      .b_lp_rx_kind  (b_lp_rx_kind),
      .b_lp_tx_valid (b_lp_tx_valid),
      .b_lp_tx_kind  (b_lp_tx_kind),
      .b_lp_tx_ready (b_lp_tx_ready),
      .b_commit      (b_lp_commit),
      .b_port_idle   (b_port_idle),
      .b_hop_clear   (b_port_rxbuf_clear),
      .b_state       (b_sts_state),
      .sfb_ab_empty  (sfb_ab_empty),
      .sfb_ba_empty  (sfb_ba_empty),
      .lpc_sleep     (lpc_sleep),
      .lpc_wake      (lpc_wake),
      .lpc_status    (lpc_status)
  );

  // register block
  wire [MRT_IRQ_W-1:0] irq_evt;

  assign irq_evt = {
    b_evt_irq[6],
    a_evt_irq[6],
    b_evt_irq[5],
    a_evt_irq[5],
    b_evt_irq[4],
    a_evt_irq[4],
    b_evt_irq[3],
    a_evt_irq[3],
    b_evt_irq[2],
    a_evt_irq[2],
    b_evt_irq[1],
    a_evt_irq[1],
    b_evt_irq[0],
    a_evt_irq[0]
  };

  mrt_csr #(
      .NUM_STACKS(NUM_STACKS),
      .SFB_DEPTH (SFB_DEPTH),
      .RPLY_DEPTH(RPLY_DEPTH),
      .EB_DEPTH  (EB_DEPTH)
  ) u_csr (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .sb_csr_a_rx_valid (a_sb_csr_rx_valid),
      .sb_csr_a_rx_msg   (a_sb_csr_rx_msg),
      .csr_sb_a_tx_valid (a_csr_sb_tx_valid),
      .csr_sb_a_tx_msg   (a_csr_sb_tx_msg),
      .sb_csr_a_tx_ready (a_sb_csr_tx_ready),
      .sb_csr_b_rx_valid (b_sb_csr_rx_valid),
      .sb_csr_b_rx_msg   (b_sb_csr_rx_msg),
      .csr_sb_b_tx_valid (b_csr_sb_tx_valid),
      .csr_sb_b_tx_msg   (b_csr_sb_tx_msg),
      .sb_csr_b_tx_ready (b_sb_csr_tx_ready),
      .cfg_a_en          (cfg_a_en),
      .cfg_b_en          (cfg_b_en),
      .cfg_lp_en         (cfg_lp_en),
      .cfg_skip_interval (cfg_skip_interval),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_err_limit     (cfg_err_limit),
      .cfg_retrain_limit (cfg_retrain_limit),
      .cfg_idle_limit    (cfg_idle_limit),
      .cfg_drr_quantum   (cfg_drr_quantum),
      .cfg_pool_cap      (cfg_pool_cap),
      .cfg_lp_timeout    (cfg_lp_timeout),
      .cfg_a_retrain     (cfg_a_retrain),
      .cfg_b_retrain     (cfg_b_retrain),
      .cfg_wake          (cfg_wake),
      .cfg_ct_ab_en      (cfg_ct_ab_en),
      .cfg_ct_ba_en      (cfg_ct_ba_en),
      .sts_a_state       (a_sts_state),
      .sts_a_width8      (a_sts_width8),
      .sts_a_kept        (a_sts_kept),
      .sts_a_null_ok     (a_sts_null_ok),
      .sts_a_eb_fill     (a_sts_eb_fill),
      .sts_a_rx_lanes    (a_sts_rx_lanes),
      .sts_a_tx_lanes    (a_sts_tx_lanes),
      .sts_b_state       (b_sts_state),
      .sts_b_width8      (b_sts_width8),
      .sts_b_kept        (b_sts_kept),
      .sts_b_null_ok     (b_sts_null_ok),
      .sts_b_eb_fill     (b_sts_eb_fill),
      .sts_b_rx_lanes    (b_sts_rx_lanes),
      .sts_b_tx_lanes    (b_sts_tx_lanes),
      .sts_lp            (lpc_status),
      .evt_a             (a_evt_hop),
      .evt_a_corrected   (a_evt_corrected),
      .evt_a_lane        (a_evt_lane_fix),
      .evt_a_lane_add    (a_evt_lane_add),
      .evt_a_lane_errors (a_evt_lane_errors),
      .evt_a_dropped_both(a_evt_dropped_both),
      .evt_a_nullified   (a_evt_nullified),
      .evt_a_ct_good     (a_evt_ct_good),
      .evt_a_ct_null     (a_evt_ct_null),
      .evt_b             (b_evt_hop),
      .evt_b_corrected   (b_evt_corrected),
      .evt_b_lane        (b_evt_lane_fix),
      .evt_b_lane_add    (b_evt_lane_add),
      .evt_b_lane_errors (b_evt_lane_errors),
      .evt_b_dropped_both(b_evt_dropped_both),
      .evt_b_nullified   (b_evt_nullified),
      .evt_b_ct_good     (b_evt_ct_good),
      .evt_b_ct_null     (b_evt_ct_null),
      .irq_evt           (irq_evt),
      .err_a_valid       (a_err_valid),
      .err_a_code        (a_err_code),
      .err_a_detail      (a_err_detail),
      .err_b_valid       (b_err_valid),
      .err_b_code        (b_err_code),
      .err_b_detail      (b_err_detail)
  );

endmodule
