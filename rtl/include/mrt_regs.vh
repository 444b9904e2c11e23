// Meuse-RT register map, fields, reset values, error codes and counters

/* verilator lint_off UNUSEDPARAM */  // every unit includes the whole file

// register byte addresses
localparam MRT_REG_ADDR_W = 12;
localparam MRT_REG_W = 32;
localparam [11:0] MRT_REG_ID = 12'h000;
localparam [11:0] MRT_REG_PARAM = 12'h004;
localparam [11:0] MRT_REG_CTRL = 12'h008;
localparam [11:0] MRT_REG_SKIP_INTERVAL = 12'h00C;
localparam [11:0] MRT_REG_REPLAY_TIMEOUT = 12'h010;
localparam [11:0] MRT_REG_RETRAIN_CFG = 12'h014;
localparam [11:0] MRT_REG_DRR_QUANTUM = 12'h018;
localparam [11:0] MRT_REG_POOL_CAP = 12'h01C;
localparam [11:0] MRT_REG_LP_CFG = 12'h020;
localparam [11:0] MRT_REG_CT_CTRL = 12'h024;
localparam [11:0] MRT_REG_A_STATUS = 12'h040;
localparam [11:0] MRT_REG_A_RX_LANES = 12'h044;
localparam [11:0] MRT_REG_A_TX_LANES = 12'h048;
localparam [11:0] MRT_REG_B_STATUS = 12'h050;
localparam [11:0] MRT_REG_B_RX_LANES = 12'h054;
localparam [11:0] MRT_REG_B_TX_LANES = 12'h058;
localparam [11:0] MRT_REG_LP_STATUS = 12'h060;
localparam [11:0] MRT_REG_IRQ_STATUS = 12'h080;
localparam [11:0] MRT_REG_IRQ_ENABLE = 12'h084;
localparam [11:0] MRT_REG_IRQ_DEST = 12'h088;
localparam [11:0] MRT_REG_ERRLOG_CODE = 12'h08C;
localparam [11:0] MRT_REG_ERRLOG_DETAIL = 12'h090;
localparam [11:0] MRT_REG_A_COUNTERS = 12'h100;
localparam [11:0] MRT_REG_B_COUNTERS = 12'h140;
localparam [11:0] MRT_REG_A_NULLIFIED = 12'h180;
localparam [11:0] MRT_REG_A_CT_GOOD = 12'h184;
localparam [11:0] MRT_REG_A_CT_NULL = 12'h188;
localparam [11:0] MRT_REG_B_NULLIFIED = 12'h190;
localparam [11:0] MRT_REG_B_CT_GOOD = 12'h194;
localparam [11:0] MRT_REG_B_CT_NULL = 12'h198;
localparam [11:0] MRT_REG_A_LANE_COUNTERS = 12'h200;
localparam [11:0] MRT_REG_B_LANE_COUNTERS = 12'h280;

// reset values
localparam [31:0] MRT_RST_ID = 32'h4D52_5401;
localparam [31:0] MRT_RST_CTRL = 32'h0000_0003;
localparam [31:0] MRT_RST_SKIP_INTERVAL = 32'd1024;
localparam [31:0] MRT_RST_REPLAY_TIMEOUT = 32'd1024;
localparam [31:0] MRT_RST_RETRAIN_CFG = 32'h1000_0408;
localparam [31:0] MRT_RST_DRR_QUANTUM = 32'h0101_0101;
localparam [31:0] MRT_RST_LP_CFG = 32'h0000_0400;
localparam [31:0] MRT_RST_CT_CTRL = 32'h0000_0000;
localparam [31:0] MRT_RST_IRQ_ENABLE = 32'h0000_0000;
localparam [31:0] MRT_RST_IRQ_DEST = 32'h0000_0001;

// PARAM
localparam MRT_PARAM_NUM_STACKS_LSB = 0;
localparam MRT_PARAM_NUM_STACKS_W = 3;
localparam MRT_PARAM_SFB_DEPTH_LSB = 8;
localparam MRT_PARAM_SFB_DEPTH_W = 8;
localparam MRT_PARAM_RPLY_DEPTH_LSB = 16;
localparam MRT_PARAM_RPLY_DEPTH_W = 8;
localparam MRT_PARAM_EB_DEPTH_LSB = 24;
localparam MRT_PARAM_EB_DEPTH_W = 5;

// CTRL
localparam MRT_CTRL_A_EN_BIT = 0;
localparam MRT_CTRL_B_EN_BIT = 1;
localparam MRT_CTRL_LP_EN_BIT = 4;
localparam MRT_CTRL_A_RETRAIN_BIT = 8;
localparam MRT_CTRL_B_RETRAIN_BIT = 9;
localparam MRT_CTRL_WAKE_BIT = 12;

// SKIP_INTERVAL, clamped on write
localparam MRT_SKIP_INTERVAL_W = 13;
localparam [12:0] MRT_SKIP_INTERVAL_MIN = 13'd256;
localparam [12:0] MRT_SKIP_INTERVAL_MAX = 13'd4096;

// REPLAY_TIMEOUT
localparam MRT_REPLAY_TIMEOUT_W = 16;

// RETRAIN_CFG
localparam MRT_ERR_LIMIT_LSB = 0;
localparam MRT_ERR_LIMIT_W = 8;
localparam MRT_RETRAIN_LIMIT_LSB = 8;
localparam MRT_RETRAIN_LIMIT_W = 4;
localparam MRT_IDLE_LIMIT_LSB = 16;
localparam MRT_IDLE_LIMIT_W = 16;

// DRR_QUANTUM and POOL_CAP, one byte per stack
localparam MRT_STACK_FIELD_W = 8;

// LP_CFG
localparam MRT_LP_TIMEOUT_W = 16;

// CT_CTRL, one enable per direction
localparam MRT_CT_CTRL_AB_EN_BIT = 0;
localparam MRT_CT_CTRL_BA_EN_BIT = 1;

// A_STATUS and B_STATUS
localparam MRT_STATUS_STATE_LSB = 0;
localparam MRT_STATUS_STATE_W = 4;
localparam MRT_STATUS_WIDTH8_BIT = 4;
localparam MRT_STATUS_KEPT_BIT = 5;
localparam MRT_STATUS_NULL_OK_BIT = 6;
localparam MRT_STATUS_EB_FILL_LSB = 8;
localparam MRT_STATUS_EB_FILL_W = 5;

// x_RX_LANES and x_TX_LANES
localparam MRT_LANE_MASK_W = 18;

// LP_STATUS
localparam MRT_LP_STATUS_W = 3;
localparam MRT_LP_STATUS_LOW_POWER_BIT = 0;
localparam MRT_LP_STATUS_A_PENDING_BIT = 1;
localparam MRT_LP_STATUS_B_PENDING_BIT = 2;

// IRQ_STATUS and IRQ_ENABLE, port A at 2k, port B at 2k+1
localparam MRT_IRQ_W = 14;
localparam MRT_PORT_IRQ_W = MRT_IRQ_W / 2;
localparam MRT_IRQ_A_LINK_DOWN = 0;
localparam MRT_IRQ_B_LINK_DOWN = 1;
localparam MRT_IRQ_A_RETRAIN = 2;
localparam MRT_IRQ_B_RETRAIN = 3;
localparam MRT_IRQ_A_PROTO = 4;
localparam MRT_IRQ_B_PROTO = 5;
localparam MRT_IRQ_A_CRC = 6;
localparam MRT_IRQ_B_CRC = 7;
localparam MRT_IRQ_A_EB = 8;
localparam MRT_IRQ_B_EB = 9;
localparam MRT_IRQ_A_FATAL = 10;
localparam MRT_IRQ_B_FATAL = 11;
localparam MRT_IRQ_A_SIDEBAND = 12;
localparam MRT_IRQ_B_SIDEBAND = 13;

// IRQ_DEST
localparam MRT_IRQ_DEST_W = 3;
localparam MRT_IRQ_DEST_PIN_BIT = 0;
localparam MRT_IRQ_DEST_A_BIT = 1;
localparam MRT_IRQ_DEST_B_BIT = 2;

// ERRLOG_CODE
localparam MRT_ERRLOG_CODE_LSB = 0;
localparam MRT_ERRLOG_CODE_W = 8;
localparam MRT_ERRLOG_PORT_BIT = 8;
localparam MRT_ERRLOG_VALID_BIT = 31;
localparam MRT_ERRLOG_DETAIL_W = 32;

// error log codes
localparam [7:0] MRT_ERR_CRC_FAIL = 8'h01;
localparam [7:0] MRT_ERR_UNCORRECTABLE = 8'h02;
localparam [7:0] MRT_ERR_SEQ_GAP = 8'h03;
localparam [7:0] MRT_ERR_NO_CREDIT = 8'h04;
localparam [7:0] MRT_ERR_UNKNOWN_TYPE = 8'h05;
localparam [7:0] MRT_ERR_BAD_STACK = 8'h06;
localparam [7:0] MRT_ERR_ACK_WINDOW = 8'h07;
localparam [7:0] MRT_ERR_CREDIT_WINDOW = 8'h08;
localparam [7:0] MRT_ERR_EB_OVERFLOW = 8'h09;
localparam [7:0] MRT_ERR_EB_UNDERFLOW = 8'h0A;
localparam [7:0] MRT_ERR_LANE_LOSS = 8'h0B;
localparam [7:0] MRT_ERR_NO_PROGRESS = 8'h0C;
localparam [7:0] MRT_ERR_SB_CRC = 8'h0D;
localparam [7:0] MRT_ERR_NOP_SEQ = 8'h0E;
localparam [7:0] MRT_ERR_EARLY_CLOSE = 8'h0F;

// counters, 32 bits, saturating, clear on read
localparam MRT_CNT_W = 32;
localparam MRT_HOP_COUNTERS = 16;
localparam MRT_LANE_COUNTERS = 18;
localparam MRT_LANE_ERRORS_W = 11;
localparam MRT_CORRECTED_W = 3;

// per-hop counter index, at offset 4i from the port's base
localparam MRT_CNT_CORRECTED = 0;
localparam MRT_CNT_CRC_FAIL = 1;
localparam MRT_CNT_UNCORRECTABLE = 2;
localparam MRT_CNT_NAK_SENT = 3;
localparam MRT_CNT_NAK_RCVD = 4;
localparam MRT_CNT_REPLAYS = 5;
localparam MRT_CNT_TIMEOUTS = 6;
localparam MRT_CNT_RETRAINS = 7;
localparam MRT_CNT_DUPLICATES = 8;
localparam MRT_CNT_PROTO_ERR = 9;
localparam MRT_CNT_FLITS_RX = 10;
localparam MRT_CNT_FLITS_TX = 11;
localparam MRT_CNT_SKIP_DEL = 12;
localparam MRT_CNT_SKIP_INS = 13;
localparam MRT_CNT_EB_ERR = 14;
localparam MRT_CNT_DROPPED = 15;
/* verilator lint_on UNUSEDPARAM */
