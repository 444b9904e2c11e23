// Meuse-RT sideband: message layout, opcodes, link timing, TRN and LP kinds

/* verilator lint_off UNUSEDPARAM */  // every unit includes the whole file

// message layout on the wire
localparam MRT_SB_MSG_BITS = 64;
localparam MRT_SB_PAYLOAD_BITS = 56;
localparam MRT_SB_PAYLOAD_LSB = 0;
localparam MRT_SB_OP_LSB = 0;
localparam MRT_SB_OP_W = 4;
localparam MRT_SB_SEQ_LSB = 4;
localparam MRT_SB_SEQ_W = 4;
localparam MRT_SB_BODY_LSB = 8;
localparam MRT_SB_BODY_W = 48;
localparam MRT_SB_CRC_LSB = 56;
localparam MRT_SB_CRC_W = 8;
localparam [7:0] MRT_SB_CRC_POLY = 8'h07;

// message at a client port: {body, opcode}
localparam MRT_SB_CLIENT_W = 52;
localparam MRT_SB_CLIENT_BODY_LSB = 4;

// bit timing in clk cycles
localparam MRT_SB_HALF_BIT = 2;
localparam MRT_SB_BIT_CYCLES = 4;
localparam MRT_SB_GAP_CYCLES = 32;
localparam MRT_SB_PHASE_W = 2;
localparam MRT_SB_BIT_IDX_W = 6;
localparam MRT_SB_GAP_W = 6;

// transport
localparam MRT_SB_WINDOW = 4;
localparam MRT_SB_RETRY_CYCLES = 2048;
localparam MRT_SB_RETRY_W = 11;

// opcodes
localparam [3:0] MRT_SB_OP_ACK = 4'h0;
localparam [3:0] MRT_SB_OP_NAK = 4'h1;
localparam [3:0] MRT_SB_OP_REG_RD = 4'h2;
localparam [3:0] MRT_SB_OP_REG_WR = 4'h3;
localparam [3:0] MRT_SB_OP_REG_CPL = 4'h4;
localparam [3:0] MRT_SB_OP_TRN = 4'h5;
localparam [3:0] MRT_SB_OP_LP = 4'h6;
localparam [3:0] MRT_SB_OP_FWD = 4'h7;
localparam [3:0] MRT_SB_OP_ERR_RPT = 4'h8;
localparam [3:0] MRT_SB_OP_IRQ = 4'h9;
localparam [3:0] MRT_SB_OP_SYNC = 4'hA;
localparam [3:0] MRT_SB_OP_FIRST_RSVD = 4'hB;

// body fields, bit positions inside the 48-bit body
localparam MRT_SB_ACKSEQ_LSB = 0;
localparam MRT_SB_REG_ADDR_LSB = 0;
localparam MRT_SB_REG_ADDR_W = 12;
localparam MRT_SB_REG_TAG_LSB = 12;
localparam MRT_SB_REG_TAG_W = 4;
localparam MRT_SB_REG_DATA_LSB = 16;
localparam MRT_SB_REG_DATA_W = 32;
localparam MRT_SB_CPL_ERR_BIT = 0;
localparam MRT_SB_ERR_CODE_LSB = 0;
localparam MRT_SB_ERR_CODE_W = 8;
localparam MRT_SB_ERR_PORT_BIT = 8;
localparam MRT_SB_ERR_DETAIL_LSB = 16;
localparam MRT_SB_ERR_DETAIL_W = 32;
localparam MRT_SB_IRQ_LEVEL_BIT = 0;
localparam MRT_SB_SYNC_REPLY_BIT = 0;
localparam MRT_SB_KIND_LSB = 0;
localparam MRT_SB_KIND_W = 4;
localparam MRT_SB_TRN_KEPT_BIT = 4;
localparam MRT_SB_TRN_NULL_OK_BIT = 5;
localparam MRT_SB_TRN_MASK_LSB = 5;
localparam MRT_SB_TRN_MASK_W = 18;

// TRN kinds
localparam [3:0] MRT_TRN_DETECT = 4'd0;
localparam [3:0] MRT_TRN_LANES = 4'd1;
localparam [3:0] MRT_TRN_ALIGNED = 4'd2;
localparam [3:0] MRT_TRN_DOWN = 4'd3;

// LP kinds
localparam [3:0] MRT_LP_REQ = 4'd0;
localparam [3:0] MRT_LP_GRANT = 4'd1;
localparam [3:0] MRT_LP_DECLINE = 4'd2;
localparam [3:0] MRT_LP_CONFIRM = 4'd3;
localparam [3:0] MRT_LP_ABORT = 4'd4;
localparam [3:0] MRT_LP_ENTER = 4'd5;
localparam [3:0] MRT_LP_CANCEL = 4'd6;
localparam [3:0] MRT_LP_WAKE = 4'd7;
/* verilator lint_on UNUSEDPARAM */
