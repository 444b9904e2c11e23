// Register block. APB and the register requests of the two sideband ports
// share one register access per cycle, APB first, then port A, then port B,
// and each access takes effect at one clock edge, so a later one sees the
// effect of an earlier one. An APB access is carried out at the edge that
// ends its setup phase (or, for an access left waiting by reset, at the first
// edge out of reset) and is answered with pready in the following cycle.
module mrt_csr #(
    parameter NUM_STACKS = 4,
    parameter SFB_DEPTH  = 64,
    parameter RPLY_DEPTH = 64,
    parameter EB_DEPTH   = 8
) (
    clk,
    rst_n,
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
    irq,
    sb_csr_a_rx_valid,
    sb_csr_a_rx_msg,
    csr_sb_a_tx_valid,
    csr_sb_a_tx_msg,
    sb_csr_a_tx_ready,
    sb_csr_b_rx_valid,
    sb_csr_b_rx_msg,
    csr_sb_b_tx_valid,
    csr_sb_b_tx_msg,
    sb_csr_b_tx_ready,
    cfg_a_en,
    cfg_b_en,
    cfg_lp_en,
    cfg_skip_interval,
    cfg_replay_timeout,
    cfg_err_limit,
    cfg_retrain_limit,
    cfg_idle_limit,
    cfg_drr_quantum,
    cfg_pool_cap,
    cfg_lp_timeout,
    cfg_a_retrain,
    cfg_b_retrain,
    cfg_wake,
    cfg_ct_ab_en,
    cfg_ct_ba_en,
    sts_a_state,
    sts_a_width8,
    sts_a_kept,
    sts_a_null_ok,
    sts_a_eb_fill,
    sts_a_rx_lanes,
    sts_a_tx_lanes,
    sts_b_state,
    sts_b_width8,
    sts_b_kept,
    sts_b_null_ok,
    sts_b_eb_fill,
    sts_b_rx_lanes,
    sts_b_tx_lanes,
    sts_lp,
    evt_a,
    evt_a_corrected,
    evt_a_lane,
    evt_a_lane_add,
    evt_a_lane_errors,
    evt_a_dropped_both,
    evt_a_nullified,
    evt_a_ct_good,
    evt_a_ct_null,
    evt_b,
    evt_b_corrected,
    evt_b_lane,
    evt_b_lane_add,
    evt_b_lane_errors,
    evt_b_dropped_both,
    evt_b_nullified,
    evt_b_ct_good,
    evt_b_ct_null,
    irq_evt,
    err_a_valid,
    err_a_code,
    err_a_detail,
    err_b_valid,
    err_b_code,
    err_b_detail
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  `include "mrt_sb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CSR_WORD_W = MRT_REG_ADDR_W - 2;
  localparam CSR_STRB_W = MRT_REG_W / 8;
  localparam CSR_PROT_W = 3;
  localparam CSR_HOP_INDEX_W = 4;
  localparam CSR_LANE_INDEX_W = 5;
  localparam CSR_LANE_ERR_BUS_W = MRT_LANE_COUNTERS * MRT_LANE_ERRORS_W;
  localparam CSR_STACKS_MAX = MRT_REG_W / MRT_STACK_FIELD_W;
  localparam [MRT_REG_W-1:0] CSR_POOL = SFB_DEPTH - MRT_RESERVED_PER_STACK * NUM_STACKS;
  localparam [MRT_REG_W-1:0] CSR_POOL_HALF = CSR_POOL >> 1;
  localparam [MRT_STACK_FIELD_W-1:0] CSR_POOL_CAP_RST = CSR_POOL_HALF[MRT_STACK_FIELD_W-1:0];
  localparam [MRT_STACK_FIELD_W-1:0] CSR_POOL_SIZE = CSR_POOL[MRT_STACK_FIELD_W-1:0];
  localparam [MRT_STACK_FIELD_W-1:0] CSR_QUANTUM_MIN = 1;
  localparam [MRT_REPLAY_TIMEOUT_W-1:0] CSR_TIMEOUT_MIN = 1;
  localparam [MRT_REG_W-1:0] CSR_RETRAIN_CFG_MASK = 32'hFFFF_0FFF;

  localparam [MRT_REG_W-1:0] CSR_PARAM_VALUE =
      (NUM_STACKS << MRT_PARAM_NUM_STACKS_LSB) |
      (SFB_DEPTH << MRT_PARAM_SFB_DEPTH_LSB) |
      (RPLY_DEPTH << MRT_PARAM_RPLY_DEPTH_LSB) |
      (EB_DEPTH << MRT_PARAM_EB_DEPTH_LSB);

  // counter regions: 0x100-0x17F per-hop, 0x200-0x2FF lane
  localparam CSR_HOP_REGION_LSB = 7;
  localparam CSR_LANE_REGION_LSB = 8;
  localparam CSR_HOP_REGION_W = MRT_REG_ADDR_W - CSR_HOP_REGION_LSB;
  localparam CSR_LANE_REGION_W = MRT_REG_ADDR_W - CSR_LANE_REGION_LSB;
  localparam [CSR_HOP_REGION_W-1:0] CSR_HOP_REGION =
      MRT_REG_A_COUNTERS[MRT_REG_ADDR_W-1:CSR_HOP_REGION_LSB];
  localparam [CSR_LANE_REGION_W-1:0] CSR_LANE_REGION =
      MRT_REG_A_LANE_COUNTERS[MRT_REG_ADDR_W-1:CSR_LANE_REGION_LSB];

  input wire clk;
  input wire rst_n;

  // APB completer
  /* verilator lint_off UNUSEDSIGNAL */  // byte offset ignored; the phase follows from pready
  input wire [MRT_REG_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire pwrite;
  input wire [MRT_REG_W-1:0] pwdata;
  input wire [CSR_STRB_W-1:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
  input wire [CSR_PROT_W-1:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [MRT_REG_W-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output reg irq;

  // sideband client ports
  input wire sb_csr_a_rx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] sb_csr_a_rx_msg;
  output wire csr_sb_a_tx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] csr_sb_a_tx_msg;
  input wire sb_csr_a_tx_ready;
  input wire sb_csr_b_rx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] sb_csr_b_rx_msg;
  output wire csr_sb_b_tx_valid;
  output wire [MRT_SB_CLIENT_W-1:0] csr_sb_b_tx_msg;
  input wire sb_csr_b_tx_ready;

  // configuration
  output wire cfg_a_en;
  output wire cfg_b_en;
  output wire cfg_lp_en;
  output wire [MRT_SKIP_INTERVAL_W-1:0] cfg_skip_interval;
  output wire [MRT_REPLAY_TIMEOUT_W-1:0] cfg_replay_timeout;
  output wire [MRT_ERR_LIMIT_W-1:0] cfg_err_limit;
  output wire [MRT_RETRAIN_LIMIT_W-1:0] cfg_retrain_limit;
  output wire [MRT_IDLE_LIMIT_W-1:0] cfg_idle_limit;
  output wire [MRT_REG_W-1:0] cfg_drr_quantum;
  output wire [MRT_REG_W-1:0] cfg_pool_cap;
  output wire [MRT_LP_TIMEOUT_W-1:0] cfg_lp_timeout;
  output reg cfg_a_retrain;
  output reg cfg_b_retrain;
  output reg cfg_wake;
  output wire cfg_ct_ab_en;
  output wire cfg_ct_ba_en;

  // status
  input wire [MRT_STATUS_STATE_W-1:0] sts_a_state;
  input wire sts_a_width8;
  input wire sts_a_kept;
  input wire sts_a_null_ok;
  input wire [MRT_STATUS_EB_FILL_W-1:0] sts_a_eb_fill;
  input wire [MRT_LANE_MASK_W-1:0] sts_a_rx_lanes;
  input wire [MRT_LANE_MASK_W-1:0] sts_a_tx_lanes;
  input wire [MRT_STATUS_STATE_W-1:0] sts_b_state;
  input wire sts_b_width8;
  input wire sts_b_kept;
  input wire sts_b_null_ok;
  input wire [MRT_STATUS_EB_FILL_W-1:0] sts_b_eb_fill;
  input wire [MRT_LANE_MASK_W-1:0] sts_b_rx_lanes;
  input wire [MRT_LANE_MASK_W-1:0] sts_b_tx_lanes;
  input wire [MRT_LP_STATUS_W-1:0] sts_lp;

  // counter events; bit 0 of evt_x is carried by evt_x_corrected
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRT_HOP_COUNTERS-1:0] evt_a;
  input wire [MRT_HOP_COUNTERS-1:0] evt_b;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MRT_CORRECTED_W-1:0] evt_a_corrected;
  input wire [MRT_LANE_COUNTERS-1:0] evt_a_lane;
  input wire evt_a_lane_add;
  input wire [CSR_LANE_ERR_BUS_W-1:0] evt_a_lane_errors;
  input wire evt_a_dropped_both;
  input wire evt_a_nullified;
  input wire evt_a_ct_good;
  input wire evt_a_ct_null;
  input wire [MRT_CORRECTED_W-1:0] evt_b_corrected;
  input wire [MRT_LANE_COUNTERS-1:0] evt_b_lane;
  input wire evt_b_lane_add;
  input wire [CSR_LANE_ERR_BUS_W-1:0] evt_b_lane_errors;
  input wire evt_b_dropped_both;
  input wire evt_b_nullified;
  input wire evt_b_ct_good;
  input wire evt_b_ct_null;

  // interrupt events and error log
  input wire [MRT_IRQ_W-1:0] irq_evt;
  input wire err_a_valid;
  input wire [MRT_ERRLOG_CODE_W-1:0] err_a_code;
  input wire [MRT_ERRLOG_DETAIL_W-1:0] err_a_detail;
  input wire err_b_valid;
  input wire [MRT_ERRLOG_CODE_W-1:0] err_b_code;
  input wire [MRT_ERRLOG_DETAIL_W-1:0] err_b_detail;

  // sideband request queues
  wire                  csr_a_req_valid;
  wire                  csr_a_req_write;
  wire [CSR_WORD_W-1:0] csr_a_req_addr;
  wire [ MRT_REG_W-1:0] csr_a_req_data;
  wire                  csr_b_req_valid;
  wire                  csr_b_req_write;
  wire [CSR_WORD_W-1:0] csr_b_req_addr;
  wire [ MRT_REG_W-1:0] csr_b_req_data;

  // access arbitration, one per cycle
  wire                  csr_apb_exec;
  wire                  csr_a_grant;
  wire                  csr_b_grant;
  wire                  csr_acc_valid;
  wire                  csr_acc_write;
  wire [CSR_WORD_W-1:0] csr_acc_word;
  wire [ MRT_REG_W-1:0] csr_acc_wdata;
  wire [CSR_STRB_W-1:0] csr_acc_strb;
  wire [ MRT_REG_W-1:0] csr_acc_wmask;

  assign csr_apb_exec = psel & ~pready;
  assign csr_a_grant = ~csr_apb_exec & csr_a_req_valid;
  assign csr_b_grant = ~csr_apb_exec & ~csr_a_req_valid & csr_b_req_valid;
  assign csr_acc_valid = csr_apb_exec | csr_a_req_valid | csr_b_req_valid;

  assign csr_acc_write = csr_apb_exec ? pwrite :
                         csr_a_req_valid ? csr_a_req_write : csr_b_req_write;
  assign csr_acc_word  = csr_apb_exec ? paddr[MRT_REG_ADDR_W-1:2] :
                         csr_a_req_valid ? csr_a_req_addr : csr_b_req_addr;
  assign csr_acc_wdata = csr_apb_exec ? pwdata : csr_a_req_valid ? csr_a_req_data : csr_b_req_data;
  assign csr_acc_strb = csr_apb_exec ? pstrb : {CSR_STRB_W{1'b1}};

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < CSR_STRB_W; byte_index = byte_index + 1) begin : g_wmask
      assign csr_acc_wmask[8*byte_index+:8] = {8{csr_acc_strb[byte_index]}};
    end
  endgenerate

  wire [MRT_REG_ADDR_W-1:0] csr_acc_addr;
  wire                      csr_acc_wr;
  wire                      csr_acc_rd;

  assign csr_acc_addr = {csr_acc_word, 2'b00};
  assign csr_acc_wr   = csr_acc_valid & csr_acc_write;
  assign csr_acc_rd   = csr_acc_valid & ~csr_acc_write;

  // write strobes
  wire csr_we_ctrl;
  wire csr_we_skip;
  wire csr_we_timeout;
  wire csr_we_retrain;
  wire csr_we_quantum;
  wire csr_we_pool;
  wire csr_we_lp_cfg;
  wire csr_we_ct_ctrl;
  wire csr_we_irq_status;
  wire csr_we_irq_enable;
  wire csr_we_irq_dest;
  wire csr_we_errlog;

  assign csr_we_ctrl       = csr_acc_wr & (csr_acc_addr == MRT_REG_CTRL);
  assign csr_we_skip       = csr_acc_wr & (csr_acc_addr == MRT_REG_SKIP_INTERVAL);
  assign csr_we_timeout    = csr_acc_wr & (csr_acc_addr == MRT_REG_REPLAY_TIMEOUT);
  assign csr_we_retrain    = csr_acc_wr & (csr_acc_addr == MRT_REG_RETRAIN_CFG);
  assign csr_we_quantum    = csr_acc_wr & (csr_acc_addr == MRT_REG_DRR_QUANTUM);
  assign csr_we_pool       = csr_acc_wr & (csr_acc_addr == MRT_REG_POOL_CAP);
  assign csr_we_lp_cfg     = csr_acc_wr & (csr_acc_addr == MRT_REG_LP_CFG);
  assign csr_we_ct_ctrl    = csr_acc_wr & (csr_acc_addr == MRT_REG_CT_CTRL);
  assign csr_we_irq_status = csr_acc_wr & (csr_acc_addr == MRT_REG_IRQ_STATUS);
  assign csr_we_irq_enable = csr_acc_wr & (csr_acc_addr == MRT_REG_IRQ_ENABLE);
  assign csr_we_irq_dest   = csr_acc_wr & (csr_acc_addr == MRT_REG_IRQ_DEST);
  assign csr_we_errlog     = csr_acc_wr & (csr_acc_addr == MRT_REG_ERRLOG_CODE);

  // stored fields
  reg                            csr_a_en_q;
  reg                            csr_b_en_q;
  reg                            csr_lp_en_q;
  reg [ MRT_SKIP_INTERVAL_W-1:0] csr_skip_q;
  reg [MRT_REPLAY_TIMEOUT_W-1:0] csr_timeout_q;
  reg [           MRT_REG_W-1:0] csr_retrain_q;
  reg [           MRT_REG_W-1:0] csr_quantum_q;
  reg [           MRT_REG_W-1:0] csr_pool_q;
  reg [    MRT_LP_TIMEOUT_W-1:0] csr_lp_cfg_q;
  reg                            csr_ct_ab_en_q;
  reg                            csr_ct_ba_en_q;
  reg [           MRT_IRQ_W-1:0] csr_irq_status_q;
  reg [           MRT_IRQ_W-1:0] csr_irq_enable_q;
  reg [      MRT_IRQ_DEST_W-1:0] csr_irq_dest_q;
  reg                            csr_log_valid_q;
  reg                            csr_log_port_q;
  reg [   MRT_ERRLOG_CODE_W-1:0] csr_log_code_q;
  reg [ MRT_ERRLOG_DETAIL_W-1:0] csr_log_detail_q;

  // register views, 32 bits each
  reg [           MRT_REG_W-1:0] csr_ctrl_view;
  reg [           MRT_REG_W-1:0] csr_skip_view;
  reg [           MRT_REG_W-1:0] csr_timeout_view;
  reg [           MRT_REG_W-1:0] csr_lp_cfg_view;
  reg [           MRT_REG_W-1:0] csr_ct_ctrl_view;
  reg [           MRT_REG_W-1:0] csr_irq_status_view;
  reg [           MRT_REG_W-1:0] csr_irq_enable_view;
  reg [           MRT_REG_W-1:0] csr_irq_dest_view;
  reg [           MRT_REG_W-1:0] csr_log_view;
  reg [           MRT_REG_W-1:0] csr_a_status_view;
  reg [           MRT_REG_W-1:0] csr_b_status_view;

  always @* begin
    csr_ctrl_view                                                   = {MRT_REG_W{1'b0}};
    csr_ctrl_view[MRT_CTRL_A_EN_BIT]                                = csr_a_en_q;
    csr_ctrl_view[MRT_CTRL_B_EN_BIT]                                = csr_b_en_q;
    csr_ctrl_view[MRT_CTRL_LP_EN_BIT]                               = csr_lp_en_q;

    csr_skip_view                                                   = {MRT_REG_W{1'b0}};
    csr_skip_view[MRT_SKIP_INTERVAL_W-1:0]                          = csr_skip_q;

    csr_timeout_view                                                = {MRT_REG_W{1'b0}};
    csr_timeout_view[MRT_REPLAY_TIMEOUT_W-1:0]                      = csr_timeout_q;

    csr_lp_cfg_view                                                 = {MRT_REG_W{1'b0}};
    csr_lp_cfg_view[MRT_LP_TIMEOUT_W-1:0]                           = csr_lp_cfg_q;

    csr_ct_ctrl_view                                                = {MRT_REG_W{1'b0}};
    csr_ct_ctrl_view[MRT_CT_CTRL_AB_EN_BIT]                         = csr_ct_ab_en_q;
    csr_ct_ctrl_view[MRT_CT_CTRL_BA_EN_BIT]                         = csr_ct_ba_en_q;

    csr_irq_status_view                                             = {MRT_REG_W{1'b0}};
    csr_irq_status_view[MRT_IRQ_W-1:0]                              = csr_irq_status_q;

    csr_irq_enable_view                                             = {MRT_REG_W{1'b0}};
    csr_irq_enable_view[MRT_IRQ_W-1:0]                              = csr_irq_enable_q;

    csr_irq_dest_view                                               = {MRT_REG_W{1'b0}};
    csr_irq_dest_view[MRT_IRQ_DEST_W-1:0]                           = csr_irq_dest_q;

    csr_log_view                                                    = {MRT_REG_W{1'b0}};
    csr_log_view[MRT_ERRLOG_CODE_LSB+:MRT_ERRLOG_CODE_W]            = csr_log_code_q;
    csr_log_view[MRT_ERRLOG_PORT_BIT]                               = csr_log_port_q;
    csr_log_view[MRT_ERRLOG_VALID_BIT]                              = csr_log_valid_q;

    csr_a_status_view                                               = {MRT_REG_W{1'b0}};
    csr_a_status_view[MRT_STATUS_STATE_LSB+:MRT_STATUS_STATE_W]     = sts_a_state;
    csr_a_status_view[MRT_STATUS_WIDTH8_BIT]                        = sts_a_width8;
    csr_a_status_view[MRT_STATUS_KEPT_BIT]                          = sts_a_kept;
    csr_a_status_view[MRT_STATUS_NULL_OK_BIT]                       = sts_a_null_ok;
    csr_a_status_view[MRT_STATUS_EB_FILL_LSB+:MRT_STATUS_EB_FILL_W] = sts_a_eb_fill;

    csr_b_status_view                                               = {MRT_REG_W{1'b0}};
    csr_b_status_view[MRT_STATUS_STATE_LSB+:MRT_STATUS_STATE_W]     = sts_b_state;
    csr_b_status_view[MRT_STATUS_WIDTH8_BIT]                        = sts_b_width8;
    csr_b_status_view[MRT_STATUS_KEPT_BIT]                          = sts_b_kept;
    csr_b_status_view[MRT_STATUS_NULL_OK_BIT]                       = sts_b_null_ok;
    csr_b_status_view[MRT_STATUS_EB_FILL_LSB+:MRT_STATUS_EB_FILL_W] = sts_b_eb_fill;
  end

  // written values, strobed bytes over the current value
  wire [MRT_REG_W-1:0] csr_write_ones;
  wire [MRT_REG_W-1:0] csr_ctrl_new;
  wire [MRT_REG_W-1:0] csr_skip_new;
  wire [MRT_REPLAY_TIMEOUT_W-1:0] csr_timeout_new;
  wire [MRT_REG_W-1:0] csr_retrain_new;
  wire [MRT_REG_W-1:0] csr_quantum_new;
  wire [MRT_REG_W-1:0] csr_pool_new;
  wire [MRT_LP_TIMEOUT_W-1:0] csr_lp_cfg_new;
  wire [MRT_REG_W-1:0] csr_ct_ctrl_new;
  wire [MRT_IRQ_W-1:0] csr_irq_enable_new;
  wire [MRT_IRQ_DEST_W-1:0] csr_irq_dest_new;

  assign csr_write_ones = csr_acc_wdata & csr_acc_wmask;
  assign csr_ctrl_new = (csr_ctrl_view & ~csr_acc_wmask) | csr_write_ones;
  assign csr_skip_new = (csr_skip_view & ~csr_acc_wmask) | csr_write_ones;
  assign csr_ct_ctrl_new = (csr_ct_ctrl_view & ~csr_acc_wmask) | csr_write_ones;
  assign csr_timeout_new = (csr_timeout_q & ~csr_acc_wmask[MRT_REPLAY_TIMEOUT_W-1:0]) |
                           csr_write_ones[MRT_REPLAY_TIMEOUT_W-1:0];
  assign csr_retrain_new = (csr_retrain_q & ~csr_acc_wmask) | csr_write_ones;
  assign csr_quantum_new = (csr_quantum_q & ~csr_acc_wmask) | csr_write_ones;
  assign csr_pool_new = (csr_pool_q & ~csr_acc_wmask) | csr_write_ones;
  assign csr_lp_cfg_new = (csr_lp_cfg_q & ~csr_acc_wmask[MRT_LP_TIMEOUT_W-1:0]) |
                          csr_write_ones[MRT_LP_TIMEOUT_W-1:0];
  assign csr_irq_enable_new = (csr_irq_enable_q & ~csr_acc_wmask[MRT_IRQ_W-1:0]) |
                              csr_write_ones[MRT_IRQ_W-1:0];
  assign csr_irq_dest_new = (csr_irq_dest_q & ~csr_acc_wmask[MRT_IRQ_DEST_W-1:0]) |
                            csr_write_ones[MRT_IRQ_DEST_W-1:0];

  // SKIP_INTERVAL clamp, on the whole written word
  wire                           csr_skip_above;
  wire [MRT_SKIP_INTERVAL_W-1:0] csr_skip_clamped;

  assign csr_skip_above   = (csr_skip_new[MRT_REG_W-1:MRT_SKIP_INTERVAL_W] != {(MRT_REG_W - MRT_SKIP_INTERVAL_W) {1'b0}}) |
                            (csr_skip_new[MRT_SKIP_INTERVAL_W-1:0] > MRT_SKIP_INTERVAL_MAX);
  assign csr_skip_clamped = csr_skip_above ? MRT_SKIP_INTERVAL_MAX :
                            (csr_skip_new[MRT_SKIP_INTERVAL_W-1:0] < MRT_SKIP_INTERVAL_MIN) ? MRT_SKIP_INTERVAL_MIN :
                            csr_skip_new[MRT_SKIP_INTERVAL_W-1:0];

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_a_en_q     <= MRT_RST_CTRL[MRT_CTRL_A_EN_BIT];
      csr_b_en_q     <= MRT_RST_CTRL[MRT_CTRL_B_EN_BIT];
      csr_lp_en_q    <= MRT_RST_CTRL[MRT_CTRL_LP_EN_BIT];
      csr_skip_q     <= MRT_RST_SKIP_INTERVAL[MRT_SKIP_INTERVAL_W-1:0];
      csr_timeout_q  <= MRT_RST_REPLAY_TIMEOUT[MRT_REPLAY_TIMEOUT_W-1:0];
      csr_retrain_q  <= MRT_RST_RETRAIN_CFG;
      csr_quantum_q  <= MRT_RST_DRR_QUANTUM;
      csr_pool_q     <= {CSR_STACKS_MAX{CSR_POOL_CAP_RST}};
      csr_lp_cfg_q   <= MRT_RST_LP_CFG[MRT_LP_TIMEOUT_W-1:0];
      csr_ct_ab_en_q <= MRT_RST_CT_CTRL[MRT_CT_CTRL_AB_EN_BIT];
      csr_ct_ba_en_q <= MRT_RST_CT_CTRL[MRT_CT_CTRL_BA_EN_BIT];
    end else begin
      if (csr_we_ctrl) begin
        csr_a_en_q  <= csr_ctrl_new[MRT_CTRL_A_EN_BIT];
        csr_b_en_q  <= csr_ctrl_new[MRT_CTRL_B_EN_BIT];
        csr_lp_en_q <= csr_ctrl_new[MRT_CTRL_LP_EN_BIT];
      end
      if (csr_we_skip) begin
        csr_skip_q <= csr_skip_clamped;
      end
      if (csr_we_timeout) begin
        csr_timeout_q <= csr_timeout_new;
      end
      if (csr_we_retrain) begin
        csr_retrain_q <= csr_retrain_new & CSR_RETRAIN_CFG_MASK;
      end
      if (csr_we_quantum) begin
        csr_quantum_q <= csr_quantum_new;
      end
      if (csr_we_pool) begin
        csr_pool_q <= csr_pool_new;
      end
      if (csr_we_lp_cfg) begin
        csr_lp_cfg_q <= csr_lp_cfg_new;
      end
      if (csr_we_ct_ctrl) begin
        csr_ct_ab_en_q <= csr_ct_ctrl_new[MRT_CT_CTRL_AB_EN_BIT];
        csr_ct_ba_en_q <= csr_ct_ctrl_new[MRT_CT_CTRL_BA_EN_BIT];
      end
    end
  end

  // CTRL actions, one cycle after the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_a_retrain <= 1'b0;
      cfg_b_retrain <= 1'b0;
      cfg_wake      <= 1'b0;
    end else begin
      cfg_a_retrain <= csr_we_ctrl & csr_write_ones[MRT_CTRL_A_RETRAIN_BIT];
      cfg_b_retrain <= csr_we_ctrl & csr_write_ones[MRT_CTRL_B_RETRAIN_BIT];
      cfg_wake      <= csr_we_ctrl & csr_write_ones[MRT_CTRL_WAKE_BIT];
    end
  end

  // interrupts; irq follows the next register values, so it changes
  // together with IRQ_STATUS, IRQ_ENABLE and IRQ_DEST
  wire [     MRT_IRQ_W-1:0] csr_irq_status_d;
  wire [     MRT_IRQ_W-1:0] csr_irq_enable_d;
  wire [MRT_IRQ_DEST_W-1:0] csr_irq_dest_d;
  wire                      csr_irq_level_d;
  reg                       csr_irq_level_q;

  assign csr_irq_status_d = (csr_irq_status_q &
                             ~({MRT_IRQ_W{csr_we_irq_status}} & csr_write_ones[MRT_IRQ_W-1:0])) |
                            irq_evt;
  assign csr_irq_enable_d = csr_we_irq_enable ? csr_irq_enable_new : csr_irq_enable_q;
  assign csr_irq_dest_d = csr_we_irq_dest ? csr_irq_dest_new : csr_irq_dest_q;
  assign csr_irq_level_d = |(csr_irq_status_d & csr_irq_enable_d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_status_q <= {MRT_IRQ_W{1'b0}};
      csr_irq_enable_q <= MRT_RST_IRQ_ENABLE[MRT_IRQ_W-1:0];
      csr_irq_dest_q   <= MRT_RST_IRQ_DEST[MRT_IRQ_DEST_W-1:0];
      csr_irq_level_q  <= 1'b0;
      irq              <= 1'b0;
    end else begin
      csr_irq_status_q <= csr_irq_status_d;
      csr_irq_enable_q <= csr_irq_enable_d;
      csr_irq_dest_q   <= csr_irq_dest_d;
      csr_irq_level_q  <= csr_irq_level_d;
      irq              <= csr_irq_level_d & csr_irq_dest_d[MRT_IRQ_DEST_PIN_BIT];
    end
  end

  // error log; a clearing write makes room for an error in the same cycle
  wire                           csr_log_clear;
  wire                           csr_log_new;
  wire                           csr_log_new_port;
  wire [  MRT_ERRLOG_CODE_W-1:0] csr_log_new_code;
  wire [MRT_ERRLOG_DETAIL_W-1:0] csr_log_new_detail;

  assign csr_log_clear      = csr_we_errlog & csr_write_ones[MRT_ERRLOG_VALID_BIT];
  assign csr_log_new        = (err_a_valid | err_b_valid) & (~csr_log_valid_q | csr_log_clear);
  assign csr_log_new_port   = ~err_a_valid;
  assign csr_log_new_code   = err_a_valid ? err_a_code : err_b_code;
  assign csr_log_new_detail = err_a_valid ? err_a_detail : err_b_detail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_log_valid_q  <= 1'b0;
      csr_log_port_q   <= 1'b0;
      csr_log_code_q   <= {MRT_ERRLOG_CODE_W{1'b0}};
      csr_log_detail_q <= {MRT_ERRLOG_DETAIL_W{1'b0}};
    end else if (csr_log_new) begin
      csr_log_valid_q  <= 1'b1;
      csr_log_port_q   <= csr_log_new_port;
      csr_log_code_q   <= csr_log_new_code;
      csr_log_detail_q <= csr_log_new_detail;
    end else if (csr_log_clear) begin
      csr_log_valid_q  <= 1'b0;
      csr_log_port_q   <= 1'b0;
      csr_log_code_q   <= {MRT_ERRLOG_CODE_W{1'b0}};
      csr_log_detail_q <= {MRT_ERRLOG_DETAIL_W{1'b0}};
    end
  end

  // counters
  wire                         csr_hop_hit;
  wire                         csr_lane_hit;
  wire                         csr_cnt_port_b;
  wire [  CSR_HOP_INDEX_W-1:0] csr_hop_index;
  wire [ CSR_LANE_INDEX_W-1:0] csr_lane_index;
  wire [ MRT_HOP_COUNTERS-1:0] csr_hop_clear_a;
  wire [ MRT_HOP_COUNTERS-1:0] csr_hop_clear_b;
  wire [MRT_LANE_COUNTERS-1:0] csr_lane_clear_a;
  wire [MRT_LANE_COUNTERS-1:0] csr_lane_clear_b;
  wire [        MRT_CNT_W-1:0] csr_hop_a_value  [ 0:MRT_HOP_COUNTERS-1];
  wire [        MRT_CNT_W-1:0] csr_hop_b_value  [ 0:MRT_HOP_COUNTERS-1];
  wire [        MRT_CNT_W-1:0] csr_lane_a_value [0:MRT_LANE_COUNTERS-1];
  wire [        MRT_CNT_W-1:0] csr_lane_b_value [0:MRT_LANE_COUNTERS-1];

  assign csr_hop_hit = (csr_acc_addr[MRT_REG_ADDR_W-1:CSR_HOP_REGION_LSB] == CSR_HOP_REGION);
  assign csr_lane_hit   = (csr_acc_addr[MRT_REG_ADDR_W-1:CSR_LANE_REGION_LSB] == CSR_LANE_REGION) &
                          (csr_lane_index < MRT_LANE_COUNTERS);
  assign csr_hop_index = csr_acc_addr[CSR_HOP_INDEX_W+1:2];
  assign csr_lane_index = csr_acc_addr[CSR_LANE_INDEX_W+1:2];
  assign csr_cnt_port_b = csr_hop_hit ? csr_acc_addr[CSR_HOP_REGION_LSB-1] :
      csr_acc_addr[CSR_LANE_REGION_LSB-1];

  genvar cnt_index;
  generate
    for (cnt_index = 0; cnt_index < MRT_HOP_COUNTERS; cnt_index = cnt_index + 1) begin : g_hop
      localparam INC_W = (cnt_index == MRT_CNT_CORRECTED) ? MRT_CORRECTED_W : 1;
      wire [INC_W-1:0] cnt_inc_a;
      wire [INC_W-1:0] cnt_inc_b;
      wire             cnt_one_a;
      wire             cnt_one_b;

      // the second of two drops in one cycle
      if (cnt_index == MRT_CNT_DROPPED) begin : g_dropped
        assign cnt_one_a = evt_a_dropped_both;
        assign cnt_one_b = evt_b_dropped_both;
      end else begin : g_single
        assign cnt_one_a = 1'b0;
        assign cnt_one_b = 1'b0;
      end

      if (cnt_index == MRT_CNT_CORRECTED) begin : g_corrected
        assign cnt_inc_a = evt_a_corrected;
        assign cnt_inc_b = evt_b_corrected;
      end else begin : g_event
        assign cnt_inc_a = evt_a[cnt_index];
        assign cnt_inc_b = evt_b[cnt_index];
      end

      assign csr_hop_clear_a[cnt_index] = csr_acc_rd & csr_hop_hit & ~csr_cnt_port_b &
                                          (csr_hop_index == cnt_index);
      assign csr_hop_clear_b[cnt_index] = csr_acc_rd & csr_hop_hit & csr_cnt_port_b &
                                          (csr_hop_index == cnt_index);

      mrt_csr_cnt #(
          .INC_W(INC_W)
      ) u_cnt_a (
          .clk        (clk),
          .rst_n      (rst_n),
          .cnt_clear  (csr_hop_clear_a[cnt_index]),
          .cnt_inc    (cnt_inc_a),
          .cnt_inc_one(cnt_one_a),
          .cnt_value  (csr_hop_a_value[cnt_index])
      );

      mrt_csr_cnt #(
          .INC_W(INC_W)
      ) u_cnt_b (
          .clk        (clk),
          .rst_n      (rst_n),
          .cnt_clear  (csr_hop_clear_b[cnt_index]),
          .cnt_inc    (cnt_inc_b),
          .cnt_inc_one(cnt_one_b),
          .cnt_value  (csr_hop_b_value[cnt_index])
      );
    end

    for (cnt_index = 0; cnt_index < MRT_LANE_COUNTERS; cnt_index = cnt_index + 1) begin : g_lane
      wire [MRT_LANE_ERRORS_W-1:0] lane_errors_a;
      wire [MRT_LANE_ERRORS_W-1:0] lane_errors_b;

      assign lane_errors_a = {MRT_LANE_ERRORS_W{evt_a_lane_add}} &
                             evt_a_lane_errors[MRT_LANE_ERRORS_W*cnt_index+:MRT_LANE_ERRORS_W];
      assign lane_errors_b = {MRT_LANE_ERRORS_W{evt_b_lane_add}} &
                             evt_b_lane_errors[MRT_LANE_ERRORS_W*cnt_index+:MRT_LANE_ERRORS_W];

      assign csr_lane_clear_a[cnt_index] = csr_acc_rd & csr_lane_hit & ~csr_cnt_port_b &
                                           (csr_lane_index == cnt_index);
      assign csr_lane_clear_b[cnt_index] = csr_acc_rd & csr_lane_hit & csr_cnt_port_b &
                                           (csr_lane_index == cnt_index);

      mrt_csr_cnt #(
          .INC_W(MRT_LANE_ERRORS_W)
      ) u_cnt_a (
          .clk        (clk),
          .rst_n      (rst_n),
          .cnt_clear  (csr_lane_clear_a[cnt_index]),
          .cnt_inc    (lane_errors_a),
          .cnt_inc_one(evt_a_lane[cnt_index]),
          .cnt_value  (csr_lane_a_value[cnt_index])
      );

      mrt_csr_cnt #(
          .INC_W(MRT_LANE_ERRORS_W)
      ) u_cnt_b (
          .clk        (clk),
          .rst_n      (rst_n),
          .cnt_clear  (csr_lane_clear_b[cnt_index]),
          .cnt_inc    (lane_errors_b),
          .cnt_inc_one(evt_b_lane[cnt_index]),
          .cnt_value  (csr_lane_b_value[cnt_index])
      );
    end
  endgenerate

  // nullified flit counters
  wire                 csr_null_clear_a;
  wire                 csr_null_clear_b;
  wire [MRT_CNT_W-1:0] csr_null_a_value;
  wire [MRT_CNT_W-1:0] csr_null_b_value;

  assign csr_null_clear_a = csr_acc_rd & (csr_acc_addr == MRT_REG_A_NULLIFIED);
  assign csr_null_clear_b = csr_acc_rd & (csr_acc_addr == MRT_REG_B_NULLIFIED);

  mrt_csr_cnt #(
      .INC_W(1)
  ) u_null_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .cnt_clear  (csr_null_clear_a),
      .cnt_inc    (evt_a_nullified),
      .cnt_inc_one(1'b0),
      .cnt_value  (csr_null_a_value)
  );

  mrt_csr_cnt #(
      .INC_W(1)
  ) u_null_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .cnt_clear  (csr_null_clear_b),
      .cnt_inc    (evt_b_nullified),
      .cnt_inc_one(1'b0),
      .cnt_value  (csr_null_b_value)
  );

  // cut-through counters
  wire                 csr_ct_good_clear_a;
  wire                 csr_ct_null_clear_a;
  wire                 csr_ct_good_clear_b;
  wire                 csr_ct_null_clear_b;
  wire [MRT_CNT_W-1:0] csr_ct_good_a_value;
  wire [MRT_CNT_W-1:0] csr_ct_null_a_value;
  wire [MRT_CNT_W-1:0] csr_ct_good_b_value;
  wire [MRT_CNT_W-1:0] csr_ct_null_b_value;

  assign csr_ct_good_clear_a = csr_acc_rd & (csr_acc_addr == MRT_REG_A_CT_GOOD);
  assign csr_ct_null_clear_a = csr_acc_rd & (csr_acc_addr == MRT_REG_A_CT_NULL);
  assign csr_ct_good_clear_b = csr_acc_rd & (csr_acc_addr == MRT_REG_B_CT_GOOD);
  assign csr_ct_null_clear_b = csr_acc_rd & (csr_acc_addr == MRT_REG_B_CT_NULL);

  mrt_csr_cnt #(
      .INC_W(1)
  ) u_ct_good_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .cnt_clear  (csr_ct_good_clear_a),
      .cnt_inc    (evt_a_ct_good),
      .cnt_inc_one(1'b0),
      .cnt_value  (csr_ct_good_a_value)
  );

  mrt_csr_cnt #(
      .INC_W(1)
  ) u_ct_null_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .cnt_clear  (csr_ct_null_clear_a),
      .cnt_inc    (evt_a_ct_null),
      .cnt_inc_one(1'b0),
      .cnt_value  (csr_ct_null_a_value)
  );

  mrt_csr_cnt #(
      .INC_W(1)
  ) u_ct_good_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .cnt_clear  (csr_ct_good_clear_b),
      .cnt_inc    (evt_b_ct_good),
      .cnt_inc_one(1'b0),
      .cnt_value  (csr_ct_good_b_value)
  );

  mrt_csr_cnt #(
      .INC_W(1)
  ) u_ct_null_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .cnt_clear  (csr_ct_null_clear_b),
      .cnt_inc    (evt_b_ct_null),
      .cnt_inc_one(1'b0),
      .cnt_value  (csr_ct_null_b_value)
  );

  // read data and decode
  reg [MRT_REG_W-1:0] csr_rdata;
  reg                 csr_hit;
  reg                 csr_read_only;

  always @* begin
    csr_rdata     = {MRT_REG_W{1'b0}};
    csr_hit       = 1'b1;
    csr_read_only = 1'b0;
    if (csr_hop_hit) begin
      csr_rdata = csr_cnt_port_b ? csr_hop_b_value[csr_hop_index] : csr_hop_a_value[csr_hop_index];
      csr_read_only = 1'b1;
    end else if (csr_lane_hit) begin
      csr_rdata     = csr_cnt_port_b ? csr_lane_b_value[csr_lane_index] : csr_lane_a_value[csr_lane_index];
      csr_read_only = 1'b1;
    end else begin
      case (csr_acc_addr)
        MRT_REG_ID: begin
          csr_rdata     = MRT_RST_ID;
          csr_read_only = 1'b1;
        end
        MRT_REG_PARAM: begin
          csr_rdata     = CSR_PARAM_VALUE;
          csr_read_only = 1'b1;
        end
        MRT_REG_CTRL:           csr_rdata = csr_ctrl_view;
        MRT_REG_SKIP_INTERVAL:  csr_rdata = csr_skip_view;
        MRT_REG_REPLAY_TIMEOUT: csr_rdata = csr_timeout_view;
        MRT_REG_RETRAIN_CFG:    csr_rdata = csr_retrain_q;
        MRT_REG_DRR_QUANTUM:    csr_rdata = csr_quantum_q;
        MRT_REG_POOL_CAP:       csr_rdata = csr_pool_q;
        MRT_REG_LP_CFG:         csr_rdata = csr_lp_cfg_view;
        MRT_REG_CT_CTRL:        csr_rdata = csr_ct_ctrl_view;
        MRT_REG_A_STATUS: begin
          csr_rdata     = csr_a_status_view;
          csr_read_only = 1'b1;
        end
        MRT_REG_A_RX_LANES: begin
          csr_rdata     = {{(MRT_REG_W - MRT_LANE_MASK_W) {1'b0}}, sts_a_rx_lanes};
          csr_read_only = 1'b1;
        end
        MRT_REG_A_TX_LANES: begin
          csr_rdata     = {{(MRT_REG_W - MRT_LANE_MASK_W) {1'b0}}, sts_a_tx_lanes};
          csr_read_only = 1'b1;
        end
        MRT_REG_B_STATUS: begin
          csr_rdata     = csr_b_status_view;
          csr_read_only = 1'b1;
        end
        MRT_REG_B_RX_LANES: begin
          csr_rdata     = {{(MRT_REG_W - MRT_LANE_MASK_W) {1'b0}}, sts_b_rx_lanes};
          csr_read_only = 1'b1;
        end
        MRT_REG_B_TX_LANES: begin
          csr_rdata     = {{(MRT_REG_W - MRT_LANE_MASK_W) {1'b0}}, sts_b_tx_lanes};
          csr_read_only = 1'b1;
        end
        MRT_REG_LP_STATUS: begin
          csr_rdata     = {{(MRT_REG_W - MRT_LP_STATUS_W) {1'b0}}, sts_lp};
          csr_read_only = 1'b1;
        end
        MRT_REG_IRQ_STATUS:     csr_rdata = csr_irq_status_view;
        MRT_REG_IRQ_ENABLE:     csr_rdata = csr_irq_enable_view;
        MRT_REG_IRQ_DEST:       csr_rdata = csr_irq_dest_view;
        MRT_REG_ERRLOG_CODE:    csr_rdata = csr_log_view;
        MRT_REG_ERRLOG_DETAIL: begin
          csr_rdata     = csr_log_detail_q;
          csr_read_only = 1'b1;
        end
        MRT_REG_A_NULLIFIED: begin
          csr_rdata     = csr_null_a_value;
          csr_read_only = 1'b1;
        end
        MRT_REG_B_NULLIFIED: begin
          csr_rdata     = csr_null_b_value;
          csr_read_only = 1'b1;
        end
        MRT_REG_A_CT_GOOD: begin
          csr_rdata     = csr_ct_good_a_value;
          csr_read_only = 1'b1;
        end
        MRT_REG_A_CT_NULL: begin
          csr_rdata     = csr_ct_null_a_value;
          csr_read_only = 1'b1;
        end
        MRT_REG_B_CT_GOOD: begin
          csr_rdata     = csr_ct_good_b_value;
          csr_read_only = 1'b1;
        end
        MRT_REG_B_CT_NULL: begin
          csr_rdata     = csr_ct_null_b_value;
          csr_read_only = 1'b1;
        end
        default:                csr_hit = 1'b0;
      endcase
    end
  end

  wire                 csr_acc_error;
  wire [MRT_REG_W-1:0] csr_acc_rdata;

  assign csr_acc_error = ~csr_hit | (csr_acc_write & csr_read_only);
  assign csr_acc_rdata = csr_acc_write ? {MRT_REG_W{1'b0}} : csr_rdata;

  // APB response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= {MRT_REG_W{1'b0}};
    end else begin
      pready  <= csr_apb_exec;
      pslverr <= csr_apb_exec & csr_acc_error;
      prdata  <= csr_apb_exec ? csr_acc_rdata : {MRT_REG_W{1'b0}};
    end
  end

  // sideband ports
  mrt_csr_sbq u_sbq_a (
      .clk           (clk),
      .rst_n         (rst_n),
      .sbq_rx_valid  (sb_csr_a_rx_valid),
      .sbq_rx_msg    (sb_csr_a_rx_msg),
      .sbq_tx_valid  (csr_sb_a_tx_valid),
      .sbq_tx_msg    (csr_sb_a_tx_msg),
      .sbq_tx_ready  (sb_csr_a_tx_ready),
      .sbq_req_valid (csr_a_req_valid),
      .sbq_req_write (csr_a_req_write),
      .sbq_req_addr  (csr_a_req_addr),
      .sbq_req_data  (csr_a_req_data),
      .sbq_req_grant (csr_a_grant),
      .sbq_req_rdata (csr_acc_rdata),
      .sbq_req_error (csr_acc_error),
      .sbq_msg_enable(csr_irq_dest_q[MRT_IRQ_DEST_A_BIT]),
      .sbq_irq_level (csr_irq_level_q),
      .sbq_log_new   (csr_log_new),
      .sbq_log_code  (csr_log_new_code),
      .sbq_log_port  (csr_log_new_port),
      .sbq_log_detail(csr_log_new_detail)
  );

  mrt_csr_sbq u_sbq_b (
      .clk           (clk),
      .rst_n         (rst_n),
      .sbq_rx_valid  (sb_csr_b_rx_valid),
      .sbq_rx_msg    (sb_csr_b_rx_msg),
      .sbq_tx_valid  (csr_sb_b_tx_valid),
      .sbq_tx_msg    (csr_sb_b_tx_msg),
      .sbq_tx_ready  (sb_csr_b_tx_ready),
      .sbq_req_valid (csr_b_req_valid),
      .sbq_req_write (csr_b_req_write),
      .sbq_req_addr  (csr_b_req_addr),
      .sbq_req_data  (csr_b_req_data),
      .sbq_req_grant (csr_b_grant),
      .sbq_req_rdata (csr_acc_rdata),
      .sbq_req_error (csr_acc_error),
      .sbq_msg_enable(csr_irq_dest_q[MRT_IRQ_DEST_B_BIT]),
      .sbq_irq_level (csr_irq_level_q),
      .sbq_log_new   (csr_log_new),
      .sbq_log_code  (csr_log_new_code),
      .sbq_log_port  (csr_log_new_port),
      .sbq_log_detail(csr_log_new_detail)
  );

  // configuration outputs; values that act differently from what they read
  // are mapped here, so the units see the acting value
  assign cfg_a_en = csr_a_en_q;
  assign cfg_b_en = csr_b_en_q;
  assign cfg_lp_en = csr_lp_en_q;
  assign cfg_skip_interval = csr_skip_q;
  assign cfg_replay_timeout = (csr_timeout_q == {MRT_REPLAY_TIMEOUT_W{1'b0}}) ? CSR_TIMEOUT_MIN : csr_timeout_q;
  assign cfg_err_limit = csr_retrain_q[MRT_ERR_LIMIT_LSB+:MRT_ERR_LIMIT_W];
  assign cfg_retrain_limit = csr_retrain_q[MRT_RETRAIN_LIMIT_LSB+:MRT_RETRAIN_LIMIT_W];
  assign cfg_idle_limit = csr_retrain_q[MRT_IDLE_LIMIT_LSB+:MRT_IDLE_LIMIT_W];
  assign cfg_lp_timeout = csr_lp_cfg_q;
  assign cfg_ct_ab_en = csr_ct_ab_en_q;
  assign cfg_ct_ba_en = csr_ct_ba_en_q;

  genvar stack_index;
  generate
    for (
        stack_index = 0; stack_index < CSR_STACKS_MAX; stack_index = stack_index + 1
    ) begin : g_stack
      wire [MRT_STACK_FIELD_W-1:0] quantum;
      wire [MRT_STACK_FIELD_W-1:0] pool_cap;

      assign quantum = csr_quantum_q[MRT_STACK_FIELD_W*stack_index+:MRT_STACK_FIELD_W];
      assign pool_cap = csr_pool_q[MRT_STACK_FIELD_W*stack_index+:MRT_STACK_FIELD_W];

      assign cfg_drr_quantum[MRT_STACK_FIELD_W*stack_index+:MRT_STACK_FIELD_W] =
          (quantum == {MRT_STACK_FIELD_W{1'b0}}) ? CSR_QUANTUM_MIN : quantum;
      assign cfg_pool_cap[MRT_STACK_FIELD_W*stack_index+:MRT_STACK_FIELD_W] =
          (pool_cap > CSR_POOL_SIZE) ? CSR_POOL_SIZE : pool_cap;
    end
  endgenerate

endmodule
