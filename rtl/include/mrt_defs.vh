// Meuse-RT shared definitions: flit, header, beat tags, line coding, link states

/* verilator lint_off UNUSEDPARAM */
// Each module uses a few of these

// flit geometry
localparam MRT_FLIT_BYTES = 256;
localparam MRT_FLIT_W = 2048;
localparam MRT_BEAT_BYTES = 64;
localparam MRT_BEAT_W = 512;
localparam MRT_BEATS = 4;
localparam MRT_LANES = 16;
localparam MRT_PHYS_LANES = 18;
localparam MRT_LANE_W = 32;
localparam MRT_PHY_W = 576;
localparam MRT_LANE_IDX_W = 5;
localparam MRT_BEAT_IDX_W = 2;
localparam MRT_LANE_MAP_W = MRT_LANES * MRT_LANE_IDX_W;
localparam MRT_LANE_ID_BUS_W = MRT_PHYS_LANES * MRT_LANE_IDX_W;

// byte offsets inside a flit
localparam MRT_HDR_BYTE = 0;
localparam MRT_PAYLOAD_BYTE = 4;
localparam MRT_PAYLOAD_BYTES = 240;
localparam MRT_CRC_BYTE = 244;
localparam MRT_PARITY_BYTE = 248;

// CRC and parity positions inside beat 3
localparam MRT_CRC_BEAT3_LSB = 416;
localparam MRT_PARITY_BEAT3_LSB = 448;

// RS check, correction and CRC widths
localparam MRT_SYM_W = 8;
localparam MRT_CODEWORDS = 2;
localparam MRT_SYNDROMES = 4;
localparam MRT_SYN_W = 64;
localparam MRT_FIX_SLOTS = 4;
localparam MRT_FIX_W = 32;
localparam MRT_FIX_COUNT_W = 3;
localparam MRT_BYTE_IDX_W = 8;
localparam MRT_BEAT_LANE_W = 4;
localparam MRT_CRC_W = 32;

// landing ring of the store-and-forward buffer
localparam MRT_LAND_SLOTS = 8;
localparam MRT_LAND_SLOT_W = 3;
localparam MRT_POOL_CAP_W = 8;

// hop header fields (bits of the 32-bit header, bytes 0 to 3)
localparam MRT_HDR_W = 32;
localparam MRT_HDR_TYPE_LSB = 0;
localparam MRT_HDR_TYPE_W = 2;
localparam MRT_HDR_STACK_LSB = 2;
localparam MRT_HDR_STACK_W = 2;
localparam MRT_HDR_SEQ_LSB = 4;
localparam MRT_HDR_SEQ_W = 8;
localparam MRT_HDR_ACK_LSB = 12;
localparam MRT_HDR_ACK_W = 8;
localparam MRT_HDR_NAK_BIT = 20;
localparam MRT_HDR_CRSTACK_LSB = 21;
localparam MRT_HDR_CRSTACK_W = 2;
localparam MRT_HDR_CRCOUNT_LSB = 23;
localparam MRT_HDR_CRCOUNT_W = 8;
localparam MRT_HDR_RSVD_BIT = 31;

// flit types
localparam [1:0] MRT_TYPE_NOP = 2'd0;
localparam [1:0] MRT_TYPE_PAYLOAD = 2'd1;

// sequence space
localparam MRT_SEQ_W = 8;
localparam MRT_STACK_W = 2;
localparam MRT_MAX_STACKS = 4;
localparam MRT_RESERVED_PER_STACK = 4;

// beat tag {skip, beat index}
localparam MRT_TAG_W = 3;
localparam MRT_TAG_SKIP = 2;

// A closing beat that came too early leaves mrt_port as a skip beat with
// index 3. The elastic buffer only makes skip beats with index 0.
localparam [2:0] MRT_TAG_EARLY_CLOSE = 3'b111;

// line patterns, one 32-bit word per lane
localparam [31:0] MRT_TS_MARKER = 32'hB3C7_0F2D;
localparam [15:0] MRT_TS_ID_TAG = 16'hC35A;
localparam [31:0] MRT_TS_FILL_2 = 32'h5A5A_0FF0;
localparam [31:0] MRT_TS_FILL_3 = 32'h4B4B_1EE1;
localparam [31:0] MRT_TS_FILL_4 = 32'h7878_2DD2;
localparam [31:0] MRT_TS_FILL_5 = 32'h6969_3CC3;
localparam [31:0] MRT_TS_FILL_6 = 32'h1E1E_4BB4;
localparam [31:0] MRT_TS_FILL_7 = 32'h0F0F_5AA5;
localparam MRT_TS_WORDS = 8;
localparam MRT_TS_IDX_W = 3;

// lane ID word of a training set: {tag, ~lane, lane}
localparam MRT_TS_ID_WORD = 1;
localparam MRT_TS_LANE_LSB = 0;
localparam MRT_TS_LANE_W = 8;
localparam MRT_TS_LANE_INV_LSB = 8;
localparam MRT_TS_TAG_LSB = 16;
localparam MRT_TS_TAG_W = 16;
localparam [31:0] MRT_SKIP_WORD = 32'h8E3B_55C1;
localparam [31:0] MRT_SDS_WORD = 32'hD2F0_961E;

// pattern match thresholds (matching lanes out of 16, or out of 8)
localparam MRT_MATCH_MIN_16 = 12;
localparam MRT_MATCH_MIN_8 = 6;

// scrambler: x^23 + x^18 + 1, one LFSR per logical lane
localparam MRT_LFSR_W = 23;
localparam MRT_LFSR_TAP = 17;
localparam [16*23-1:0] MRT_LFSR_SEEDS = {
  23'h69078F,
  23'h7C6BB0,
  23'h4D5E0C,
  23'h435943,
  23'h05A8C2,
  23'h74133C,
  23'h764403,
  23'h1C22BE,
  23'h5E5703,
  23'h36BB4D,
  23'h0760D7,
  23'h5E5BCE,
  23'h24BD72,
  23'h134785,
  23'h3462A9,
  23'h651715
};

// link states
localparam MRT_LSTATE_W = 4;
localparam [3:0] MRT_LS_DOWN = 4'd0;
localparam [3:0] MRT_LS_DETECT = 4'd1;
localparam [3:0] MRT_LS_LANE_TEST = 4'd2;
localparam [3:0] MRT_LS_CONFIG = 4'd3;
localparam [3:0] MRT_LS_ALIGN = 4'd4;
localparam [3:0] MRT_LS_ACTIVE = 4'd5;
localparam [3:0] MRT_LS_RETRAIN = 4'd6;
localparam [3:0] MRT_LS_LOW_POWER = 4'd7;

// training steps, lane modes and link error events
localparam MRT_TRN_PHASE_W = 3;
localparam MRT_TRN_TIMER_W = 16;
localparam MRT_LANE_MODE_W = 2;
localparam MRT_LINK_EVENTS = 3;

// link error events, bit positions
localparam MRT_EVENT_NAK_SENT = 0;
localparam MRT_EVENT_NAK_RCVD = 1;
localparam MRT_EVENT_TIMEOUT = 2;

// transmit beat kinds (txs to ftx)
localparam MRT_TXKIND_W = 2;
localparam [1:0] MRT_TXK_IDLE = 2'd0;
localparam [1:0] MRT_TXK_FLIT = 2'd1;
localparam [1:0] MRT_TXK_SKIP = 2'd2;
/* verilator lint_on UNUSEDPARAM */
