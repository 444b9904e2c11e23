// Register requests and reports of one sideband port. REG_RD and REG_WR
// requests wait in a four-entry queue until the register access is granted to
// them, and each entry then keeps its completion until the message port takes
// it. The same message port carries ERR_RPT for a new error log entry and IRQ
// whenever the interrupt level differs from the level last sent. After a
// completion a waiting report goes first, so neither kind can hold off the
// other.
module mrt_csr_sbq (
    clk,
    rst_n,
    sbq_rx_valid,
    sbq_rx_msg,
    sbq_tx_valid,
    sbq_tx_msg,
    sbq_tx_ready,
    sbq_req_valid,
    sbq_req_write,
    sbq_req_addr,
    sbq_req_data,
    sbq_req_grant,
    sbq_req_rdata,
    sbq_req_error,
    sbq_msg_enable,
    sbq_irq_level,
    sbq_log_new,
    sbq_log_code,
    sbq_log_port,
    sbq_log_detail
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_regs.vh"
  `include "mrt_sb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SBQ_DEPTH = 4;
  localparam SBQ_IDX_W = 2;
  localparam SBQ_PTR_W = SBQ_IDX_W + 1;
  localparam SBQ_WORD_W = MRT_REG_ADDR_W - 2;
  localparam SBQ_BODY_W = MRT_SB_CLIENT_W - MRT_SB_OP_W;
  localparam [SBQ_PTR_W-1:0] SBQ_FULL = SBQ_DEPTH;
  localparam [SBQ_PTR_W-1:0] SBQ_STEP = 1;

  input wire clk;
  input wire rst_n;

  // sideband client port
  input wire sbq_rx_valid;
  input wire [MRT_SB_CLIENT_W-1:0] sbq_rx_msg;
  output reg sbq_tx_valid;
  output reg [MRT_SB_CLIENT_W-1:0] sbq_tx_msg;
  input wire sbq_tx_ready;

  // register access
  output wire sbq_req_valid;
  output wire sbq_req_write;
  output wire [SBQ_WORD_W-1:0] sbq_req_addr;
  output wire [MRT_REG_W-1:0] sbq_req_data;
  input wire sbq_req_grant;
  input wire [MRT_REG_W-1:0] sbq_req_rdata;
  input wire sbq_req_error;

  // reports
  input wire sbq_msg_enable;
  input wire sbq_irq_level;
  input wire sbq_log_new;
  input wire [MRT_ERRLOG_CODE_W-1:0] sbq_log_code;
  input wire sbq_log_port;
  input wire [MRT_ERRLOG_DETAIL_W-1:0] sbq_log_detail;

  // request fields
  wire [MRT_SB_OP_W-1:0] sbq_rx_op;
  /* verilator lint_off UNUSEDSIGNAL */  // byte offset of the address is ignored
  wire [ SBQ_BODY_W-1:0] sbq_rx_body;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   sbq_rx_is_rd;
  wire                   sbq_rx_is_wr;

  assign sbq_rx_op    = sbq_rx_msg[MRT_SB_OP_W-1:0];
  assign sbq_rx_body  = sbq_rx_msg[MRT_SB_CLIENT_W-1:MRT_SB_CLIENT_BODY_LSB];
  assign sbq_rx_is_rd = (sbq_rx_op == MRT_SB_OP_REG_RD);
  assign sbq_rx_is_wr = (sbq_rx_op == MRT_SB_OP_REG_WR);

  // queue pointers: [rd, ex) executed, [ex, wr) waiting for the access
  reg  [SBQ_PTR_W-1:0] sbq_wr_ptr_q;
  reg  [SBQ_PTR_W-1:0] sbq_ex_ptr_q;
  reg  [SBQ_PTR_W-1:0] sbq_rd_ptr_q;
  wire [SBQ_IDX_W-1:0] sbq_wr_idx;
  wire [SBQ_IDX_W-1:0] sbq_ex_idx;
  wire [SBQ_IDX_W-1:0] sbq_rd_idx;
  wire                 sbq_full;
  wire                 sbq_push;
  wire                 sbq_cpl_avail;
  wire                 sbq_cpl_pop;

  assign sbq_wr_idx    = sbq_wr_ptr_q[SBQ_IDX_W-1:0];
  assign sbq_ex_idx    = sbq_ex_ptr_q[SBQ_IDX_W-1:0];
  assign sbq_rd_idx    = sbq_rd_ptr_q[SBQ_IDX_W-1:0];
  assign sbq_full      = (sbq_wr_ptr_q - sbq_rd_ptr_q) == SBQ_FULL;
  assign sbq_push      = sbq_rx_valid & (sbq_rx_is_rd | sbq_rx_is_wr) & ~sbq_full;
  assign sbq_req_valid = (sbq_wr_ptr_q != sbq_ex_ptr_q);
  assign sbq_cpl_avail = (sbq_ex_ptr_q != sbq_rd_ptr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbq_wr_ptr_q <= {SBQ_PTR_W{1'b0}};
      sbq_ex_ptr_q <= {SBQ_PTR_W{1'b0}};
      sbq_rd_ptr_q <= {SBQ_PTR_W{1'b0}};
    end else begin
      if (sbq_push) begin
        sbq_wr_ptr_q <= sbq_wr_ptr_q + SBQ_STEP;
      end
      if (sbq_req_grant) begin
        sbq_ex_ptr_q <= sbq_ex_ptr_q + SBQ_STEP;
      end
      if (sbq_cpl_pop) begin
        sbq_rd_ptr_q <= sbq_rd_ptr_q + SBQ_STEP;
      end
    end
  end

  // entries; the data field holds the write data, then the read data
  reg [      SBQ_WORD_W-1:0] sbq_addr_q [0:SBQ_DEPTH-1];
  reg [MRT_SB_REG_TAG_W-1:0] sbq_tag_q  [0:SBQ_DEPTH-1];
  reg                        sbq_write_q[0:SBQ_DEPTH-1];
  reg [       MRT_REG_W-1:0] sbq_data_q [0:SBQ_DEPTH-1];
  reg                        sbq_error_q[0:SBQ_DEPTH-1];

  always @(posedge clk) begin
    if (sbq_push) begin
      sbq_addr_q[sbq_wr_idx]  <= sbq_rx_body[MRT_SB_REG_ADDR_LSB+2+:SBQ_WORD_W];
      sbq_tag_q[sbq_wr_idx]   <= sbq_rx_body[MRT_SB_REG_TAG_LSB+:MRT_SB_REG_TAG_W];
      sbq_write_q[sbq_wr_idx] <= sbq_rx_is_wr;
      sbq_data_q[sbq_wr_idx]  <= sbq_rx_body[MRT_SB_REG_DATA_LSB+:MRT_REG_W];
    end
    if (sbq_req_grant) begin
      sbq_data_q[sbq_ex_idx]  <= sbq_req_rdata;
      sbq_error_q[sbq_ex_idx] <= sbq_req_error;
    end
  end

  assign sbq_req_write = sbq_write_q[sbq_ex_idx];
  assign sbq_req_addr  = sbq_addr_q[sbq_ex_idx];
  assign sbq_req_data  = sbq_data_q[sbq_ex_idx];

  // pending ERR_RPT; a newer entry is dropped while one waits
  reg                            sbq_rpt_pend_q;
  reg  [  MRT_ERRLOG_CODE_W-1:0] sbq_rpt_code_q;
  reg                            sbq_rpt_port_q;
  reg  [MRT_ERRLOG_DETAIL_W-1:0] sbq_rpt_detail_q;
  wire                           sbq_rpt_pop;
  wire                           sbq_rpt_take;

  assign sbq_rpt_take = sbq_log_new & sbq_msg_enable & (~sbq_rpt_pend_q | sbq_rpt_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbq_rpt_pend_q <= 1'b0;
    end else if (sbq_rpt_take) begin
      sbq_rpt_pend_q <= 1'b1;
    end else if (sbq_rpt_pop) begin
      sbq_rpt_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sbq_rpt_take) begin
      sbq_rpt_code_q   <= sbq_log_code;
      sbq_rpt_port_q   <= sbq_log_port;
      sbq_rpt_detail_q <= sbq_log_detail;
    end
  end

  // pending IRQ: level differs from the one last sent
  reg  sbq_irq_sent_q;
  wire sbq_irq_want;
  wire sbq_irq_pop;

  assign sbq_irq_want = sbq_msg_enable & (sbq_irq_level != sbq_irq_sent_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbq_irq_sent_q <= 1'b0;
    end else if (sbq_irq_pop) begin
      sbq_irq_sent_q <= sbq_irq_level;
    end
  end

  // message selection
  reg  sbq_last_cpl_q;
  wire sbq_report_want;
  wire sbq_tx_free;
  wire sbq_sel_cpl;
  wire sbq_sel_rpt;
  wire sbq_sel_irq;
  wire sbq_tx_load;

  assign sbq_report_want = sbq_rpt_pend_q | sbq_irq_want;
  assign sbq_tx_free     = ~sbq_tx_valid | sbq_tx_ready;
  assign sbq_sel_cpl     = sbq_cpl_avail & ~(sbq_last_cpl_q & sbq_report_want);
  assign sbq_sel_rpt     = ~sbq_sel_cpl & sbq_rpt_pend_q;
  assign sbq_sel_irq     = ~sbq_sel_cpl & ~sbq_rpt_pend_q & sbq_irq_want;
  assign sbq_tx_load     = sbq_tx_free & (sbq_sel_cpl | sbq_sel_rpt | sbq_sel_irq);
  assign sbq_cpl_pop     = sbq_tx_load & sbq_sel_cpl;
  assign sbq_rpt_pop     = sbq_tx_load & sbq_sel_rpt;
  assign sbq_irq_pop     = sbq_tx_load & sbq_sel_irq;

  // message bodies
  reg [SBQ_BODY_W-1:0] sbq_cpl_body;
  reg [SBQ_BODY_W-1:0] sbq_rpt_body;
  reg [SBQ_BODY_W-1:0] sbq_irq_body;

  always @* begin
    sbq_cpl_body                                             = {SBQ_BODY_W{1'b0}};
    sbq_cpl_body[MRT_SB_CPL_ERR_BIT]                         = sbq_error_q[sbq_rd_idx];
    sbq_cpl_body[MRT_SB_REG_TAG_LSB+:MRT_SB_REG_TAG_W]       = sbq_tag_q[sbq_rd_idx];
    sbq_cpl_body[MRT_SB_REG_DATA_LSB+:MRT_REG_W]             = sbq_data_q[sbq_rd_idx];

    sbq_rpt_body                                             = {SBQ_BODY_W{1'b0}};
    sbq_rpt_body[MRT_SB_ERR_CODE_LSB+:MRT_ERRLOG_CODE_W]     = sbq_rpt_code_q;
    sbq_rpt_body[MRT_SB_ERR_PORT_BIT]                        = sbq_rpt_port_q;
    sbq_rpt_body[MRT_SB_ERR_DETAIL_LSB+:MRT_ERRLOG_DETAIL_W] = sbq_rpt_detail_q;

    sbq_irq_body                                             = {SBQ_BODY_W{1'b0}};
    sbq_irq_body[MRT_SB_IRQ_LEVEL_BIT]                       = sbq_irq_level;
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbq_tx_valid   <= 1'b0;
      sbq_last_cpl_q <= 1'b0;
    end else if (sbq_tx_load) begin
      sbq_tx_valid   <= 1'b1;
      sbq_last_cpl_q <= sbq_sel_cpl;
    end else if (sbq_tx_ready) begin
      sbq_tx_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbq_tx_msg <= {MRT_SB_CLIENT_W{1'b0}};
    end else if (sbq_tx_load) begin
      if (sbq_sel_cpl) begin
        sbq_tx_msg <= {sbq_cpl_body, MRT_SB_OP_REG_CPL};
      end else if (sbq_sel_rpt) begin
        sbq_tx_msg <= {sbq_rpt_body, MRT_SB_OP_ERR_RPT};
      end else begin
        sbq_tx_msg <= {sbq_irq_body, MRT_SB_OP_IRQ};
      end
    end
  end

endmodule
