// Transmit scheduler of one port. A flit is chosen as soon as one of two flit
// buffers is free: the replay head first, otherwise a new flit by deficit round
// robin, and every flit is filled through the sfb read port. The beat register
// in front of mrt_ftx picks what starts at each flit boundary only when it
// loads the first beat, so a flit that lands late can still claim a slot that
// would have carried a NOP. The header is rewritten on the way out and the CRC
// is carried across with the header delta. In cut-through mode a flit that is
// still landing streams into a free buffer and may start before its decision,
// which is settled at its last beat: good, or nullified with the complement
// of the CRC we compute over the bytes we sent.
module mrt_txs (
    clk,
    rst_n,
    txs_enable,
    txs_clear,
    txs_width8,
    cfg_skip_interval,
    cfg_drr_quantum,
    lrx_ack_seq,
    lrx_nak_req,
    txs_nak_sent,
    lrx_cr_valid,
    lrx_cr_stack,
    lrx_cr_count,
    lrx_rxack_valid,
    lrx_rxack_nak,
    lrx_timeout,
    txs_cr_count,
    cfg_ct_en,
    trn_nbr_null_ok,
    trn_far_width8,
    lrx_hold_valid,
    lrx_hold_stack,
    sfb_q_valid,
    sfb_q_head,
    txs_q_pop,
    txs_q_stack,
    txs_rd_valid,
    txs_rd_entry,
    sfb_rd_ready,
    sfb_rd_valid,
    sfb_rd_idx,
    sfb_rd_data,
    txs_ct_want,
    txs_ct_good,
    sfb_ct_valid,
    sfb_ct_first,
    sfb_ct_decided,
    sfb_ct_clean,
    sfb_ct_entry,
    txs_push_valid,
    txs_push_entry,
    txs_push_stack,
    rply_next_seq,
    rply_full,
    rply_replay_valid,
    rply_replay_entry,
    rply_replay_stack,
    rply_replay_seq,
    txs_replay_pop,
    rply_replay_start,
    txs_rewind,
    ftx_beat_ready,
    txs_beat_kind,
    txs_beat_idx,
    txs_beat_data,
    txs_ev_flit,
    txs_ev_nop,
    txs_ev_replay,
    txs_ev_ct_good,
    txs_ev_ct_null
);

  parameter NUM_STACKS = 4;
  parameter SFB_DEPTH = 64;

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  `include "mrt_crc_tab.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = NUM_STACKS;
  localparam EW = $clog2(SFB_DEPTH);
  localparam BW = MRT_BEAT_W;
  localparam HW = MRT_HDR_W;
  localparam SW = MRT_SEQ_W;
  localparam CW = MRT_HDR_CRCOUNT_W;
  localparam STW = MRT_STACK_W;
  localparam QW = MRT_STACK_FIELD_W;
  localparam IW = MRT_SKIP_INTERVAL_W;
  localparam CRC_W = 32;
  localparam CRC_LSB = MRT_CRC_BEAT3_LSB;
  localparam BUFFERS = 2;
  localparam UNIT_W = 2;
  localparam RD_GAP_W = 2;
  localparam [MRT_BEAT_IDX_W-1:0] IDX_FIRST = 2'd0;
  localparam [MRT_BEAT_IDX_W-1:0] IDX_ONE = 2'd1;
  localparam [MRT_BEAT_IDX_W-1:0] IDX_BEFORE_LAST = 2'd2;
  localparam [MRT_BEAT_IDX_W-1:0] IDX_LAST = 2'd3;
  localparam [RD_GAP_W-1:0] RD_GAP = 2'd3;
  localparam [STW-1:0] STACK_ZERO = {STW{1'b0}};
  localparam [31:0] LAST_STACK_VALUE = NS - 1;
  localparam [STW-1:0] LAST_STACK = LAST_STACK_VALUE[STW-1:0];
  localparam [IW-1:0] SKIP_COUNT_MAX = {IW{1'b1}};

  // units a beat can belong to
  localparam [UNIT_W-1:0] UNIT_NOP = 2'd0;
  localparam [UNIT_W-1:0] UNIT_NEW = 2'd1;
  localparam [UNIT_W-1:0] UNIT_REPLAY = 2'd2;
  localparam [UNIT_W-1:0] UNIT_CT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire txs_enable;
  input wire txs_clear;
  input wire txs_width8;
  input wire [IW-1:0] cfg_skip_interval;
  input wire [NS*QW-1:0] cfg_drr_quantum;

  // own receiver
  input wire [SW-1:0] lrx_ack_seq;
  input wire lrx_nak_req;
  output reg txs_nak_sent;
  input wire lrx_cr_valid;
  input wire [STW-1:0] lrx_cr_stack;
  input wire [CW-1:0] lrx_cr_count;
  input wire lrx_rxack_valid;
  input wire lrx_rxack_nak;
  input wire lrx_timeout;
  input wire [NS*CW-1:0] txs_cr_count;

  // cut-through enable, the neighbor's NULL_OK and the far port's width
  input wire cfg_ct_en;
  input wire trn_nbr_null_ok;
  input wire trn_far_width8;

  // far receiver: a flit for this port has landed and is not decided yet
  input wire lrx_hold_valid;
  input wire [STW-1:0] lrx_hold_stack;

  // sfb feeding this port
  input wire [NS-1:0] sfb_q_valid;
  input wire [NS*EW-1:0] sfb_q_head;
  output wire txs_q_pop;
  output wire [STW-1:0] txs_q_stack;
  output wire txs_rd_valid;
  output wire [EW-1:0] txs_rd_entry;
  input wire sfb_rd_ready;
  input wire sfb_rd_valid;
  input wire [MRT_BEAT_IDX_W-1:0] sfb_rd_idx;
  input wire [BW-1:0] sfb_rd_data;

  // landing stream for a cut-through copy
  output reg txs_ct_want;
  output reg txs_ct_good;
  input wire sfb_ct_valid;
  input wire sfb_ct_first;
  input wire sfb_ct_decided;
  input wire sfb_ct_clean;
  input wire [EW-1:0] sfb_ct_entry;

  // replay ring
  output wire txs_push_valid;
  output wire [EW-1:0] txs_push_entry;
  output wire [STW-1:0] txs_push_stack;
  input wire [SW-1:0] rply_next_seq;
  input wire rply_full;
  input wire rply_replay_valid;
  input wire [EW-1:0] rply_replay_entry;
  input wire [STW-1:0] rply_replay_stack;
  input wire [SW-1:0] rply_replay_seq;
  output wire txs_replay_pop;
  input wire rply_replay_start;
  output wire txs_rewind;

  // mrt_ftx
  input wire ftx_beat_ready;
  output wire [MRT_TXKIND_W-1:0] txs_beat_kind;
  output wire [MRT_BEAT_IDX_W-1:0] txs_beat_idx;
  output wire [BW-1:0] txs_beat_data;

  // events
  output reg txs_ev_flit;
  output reg txs_ev_nop;
  output reg txs_ev_replay;
  output reg txs_ev_ct_good;
  output reg txs_ev_ct_null;

  function [CRC_W-1:0] crc_delta;
    input [HW-1:0] diff;
    integer column;
    begin
      crc_delta = {CRC_W{1'b0}};
      for (column = 0; column < HW; column = column + 1) begin
        if (diff[column]) begin
          crc_delta = crc_delta ^ MRT_CRC_HDR_MAT[CRC_W*column+:CRC_W];
        end
      end
    end
  endfunction

  // CRC of the bytes a cut-through copy sends. Each beat is reduced with a
  // zero start state, beat 3 with its bytes from 244 on masked, and a fixed
  // matrix per beat position moves the result to the end of byte 243. Beat 3
  // is reduced as a whole beat, so its matrix steps the register back over
  // the 96 masked bits.
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam LAST_BITS = MRT_CRC_BEAT3_LSB;

  `include "mrt_crc_fn.vh"

  function [CRC_W-1:0] zero_back;
    input [CRC_W-1:0] state;
    begin
      zero_back = state[CRC_W-1] ? {state[CRC_W-2:0] ^ CRC_POLY[CRC_W-2:0], 1'b1} :
          {state[CRC_W-2:0], 1'b0};
    end
  endfunction

  // data bit i of a beat leaves POLY stepped by the bits behind it
  function [BW*CRC_W-1:0] data_columns;
    input integer bits;
    integer bit_index;
    reg [CRC_W-1:0] column;
    begin
      column = CRC_POLY;
      for (bit_index = bits - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        data_columns[CRC_W*bit_index+:CRC_W] = column;
        column = zero_step(column);
      end
    end
  endfunction

  // columns of the map that moves a CRC state by a number of zero bits,
  // forward for a positive count and back for a negative one
  function [CRC_W*CRC_W-1:0] shift_columns;
    input integer bits;
    integer column;
    integer step;
    reg [CRC_W-1:0] state;
    begin
      for (column = 0; column < CRC_W; column = column + 1) begin
        state = {{(CRC_W - 1) {1'b0}}, 1'b1} << column;
        for (step = 0; step < bits; step = step + 1) state = zero_step(state);
        for (step = 0; step < -bits; step = step + 1) state = zero_back(state);
        shift_columns[CRC_W*column+:CRC_W] = state;
      end
    end
  endfunction

  localparam [BW*CRC_W-1:0] BEAT_COLS = data_columns(BW);
  localparam [CRC_W*CRC_W-1:0] BEAT0_COLS = shift_columns(LAST_BITS + 2 * BW);
  localparam [CRC_W*CRC_W-1:0] BEAT1_COLS = shift_columns(LAST_BITS + BW);
  localparam [CRC_W*CRC_W-1:0] BEAT2_COLS = shift_columns(LAST_BITS);
  localparam [CRC_W*CRC_W-1:0] BEAT3_COLS = shift_columns(LAST_BITS - BW);
  localparam [CRC_W-1:0] CRC_ZERO_FLIT = zero_run(CRC_INIT, LAST_BITS + 3 * BW) ^ CRC_INIT;

  function [CRC_W-1:0] crc_beat;
    input [BW-1:0] data;
    integer bit_index;
    begin
      crc_beat = {CRC_W{1'b0}};
      for (bit_index = 0; bit_index < BW; bit_index = bit_index + 1) begin
        crc_beat = crc_beat ^ ({CRC_W{data[bit_index]}} & BEAT_COLS[CRC_W*bit_index+:CRC_W]);
      end
    end
  endfunction

  function [CRC_W-1:0] crc_move;
    input [CRC_W*CRC_W-1:0] columns;
    input [CRC_W-1:0] state;
    integer column;
    begin
      crc_move = {CRC_W{1'b0}};
      for (column = 0; column < CRC_W; column = column + 1) begin
        crc_move = crc_move ^ ({CRC_W{state[column]}} & columns[CRC_W*column+:CRC_W]);
      end
    end
  endfunction

  function [STW-1:0] stack_after;
    input [STW-1:0] stack;
    begin
      stack_after = (stack == LAST_STACK) ? STACK_ZERO : stack + 1'b1;
    end
  endfunction

  // stack vectors padded to four stacks
  wire [MRT_MAX_STACKS*EW-1:0] txs_q_head_all;
  wire [MRT_MAX_STACKS*CW-1:0] txs_cr_count_all;

  genvar stack;
  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_pad
      if (stack < NS) begin : g_used
        assign txs_q_head_all[EW*stack+:EW]   = sfb_q_head[EW*stack+:EW];
        assign txs_cr_count_all[CW*stack+:CW] = txs_cr_count[CW*stack+:CW];
      end else begin : g_unused
        assign txs_q_head_all[EW*stack+:EW]   = {EW{1'b0}};
        assign txs_cr_count_all[CW*stack+:CW] = {CW{1'b0}};
      end
    end
  endgenerate

  // beat register in front of mrt_ftx
  reg [MRT_TXKIND_W-1:0] txs_out_kind_q;
  reg [MRT_BEAT_IDX_W-1:0] txs_out_idx_q;
  reg [UNIT_W-1:0] txs_out_unit_q;
  reg [BW-1:0] txs_out_data_q;

  wire txs_out_flit;
  wire txs_out_start;
  wire txs_withdraw;
  wire txs_out_taken;
  wire txs_hdr_taken;
  wire txs_nop_ok;

  // A NAK or timeout seen in this cycle holds back a first beat that is on
  // offer, and a skip set goes instead. The beat is either taken back in the
  // next cycle, when the replay starts, or offered again. At 8 lanes a NOP on
  // offer is held back the same way once a flit is chosen or a replay is
  // pending, because mrt_ftx puts its first word on the wire only in the next
  // cycle and the NOP would cost the flit a whole 8-cycle slot.
  assign txs_out_flit = txs_out_kind_q == MRT_TXK_FLIT;
  assign txs_out_start = (txs_out_kind_q == MRT_TXK_SKIP) || (txs_out_flit && (txs_out_idx_q == IDX_FIRST));
  assign txs_withdraw = (((lrx_rxack_valid & lrx_rxack_nak) | lrx_timeout | rply_replay_start) |
      (txs_width8 & (txs_out_unit_q == UNIT_NOP) & ~txs_nop_ok)) &
      txs_out_flit & (txs_out_idx_q == IDX_FIRST);
  assign txs_beat_kind = !txs_enable ? MRT_TXK_IDLE :
      (((txs_out_kind_q == MRT_TXK_IDLE) || txs_withdraw) ? MRT_TXK_SKIP : txs_out_kind_q);
  assign txs_beat_idx = txs_out_idx_q;
  assign txs_beat_data = txs_out_data_q;
  assign txs_out_taken = ftx_beat_ready & txs_enable & (txs_out_kind_q != MRT_TXK_IDLE) & ~txs_withdraw;
  assign txs_hdr_taken = txs_out_taken & txs_out_flit & (txs_out_idx_q == IDX_FIRST);

  // flit buffers, two deep
  reg [BUFFERS-1:0] txs_buf_valid_q;
  reg txs_head_q;
  reg [BUFFERS*MRT_BEATS-1:0] txs_buf_have_q;
  reg [BUFFERS-1:0] txs_buf_replay_q;
  reg [SW-1:0] txs_buf_seq_q[0:1];
  reg [STW-1:0] txs_buf_stack_q[0:1];
  reg [BW-1:0] txs_buf_data_q[0:7];

  // cut-through state: idle, streaming before the start, on the wire
  localparam CT_W = 2;
  localparam [CT_W-1:0] CT_IDLE = 2'd0;
  localparam [CT_W-1:0] CT_PEND = 2'd1;
  localparam [CT_W-1:0] CT_SEND = 2'd2;

  reg [CT_W-1:0] txs_ct_state_q;
  reg txs_ct_lock_q;
  wire txs_ct_enter;
  wire txs_ct_write;
  wire txs_ct_taken;
  wire txs_ct_last;
  wire txs_ct_pass;
  wire txs_ct_push;
  wire txs_ct_ready;
  wire txs_ct_go;
  wire [STW-1:0] txs_ct_stack;

  // takeback on a replay start or when the hop stops
  wire txs_takeback;
  wire txs_head_in_use;
  wire txs_release;
  wire txs_keep_head;
  wire txs_keep_stream;

  assign txs_takeback = rply_replay_start | ~txs_enable;
  assign txs_head_in_use = txs_out_flit & (txs_out_unit_q != UNIT_NOP) &
      ((txs_out_idx_q == IDX_ONE) | (txs_out_idx_q == IDX_BEFORE_LAST));
  assign txs_keep_stream = txs_enable & txs_head_in_use;
  assign txs_keep_head = txs_keep_stream & ~txs_release;

  // read returns, two cycles after acceptance
  reg [RD_GAP_W-1:0] txs_rd_wait_q;
  reg txs_rd_p1_live_q;
  reg txs_rd_p1_buf_q;
  reg txs_rd_p2_live_q;
  reg txs_rd_p2_buf_q;
  reg txs_ret_live_q;
  reg txs_ret_buf_q;

  wire txs_ret_first;
  wire txs_ret_buf;
  wire txs_ret_live;
  wire txs_ret_write;

  wire txs_p1_stays;
  wire txs_p2_stays;
  wire txs_ret_stays;
  wire txs_landing_stays;

  assign txs_p1_stays = ~txs_takeback | (txs_keep_stream & (txs_rd_p1_buf_q == txs_head_q));
  assign txs_p2_stays = ~txs_takeback | (txs_keep_stream & (txs_rd_p2_buf_q == txs_head_q));
  assign txs_ret_stays = ~txs_takeback | (txs_keep_stream & (txs_ret_buf_q == txs_head_q));

  assign txs_ret_first = sfb_rd_idx == IDX_FIRST;
  assign txs_ret_buf = txs_ret_first ? txs_rd_p2_buf_q : txs_ret_buf_q;
  assign txs_ret_live = txs_ret_first ? txs_rd_p2_live_q : txs_ret_live_q;
  assign txs_landing_stays = txs_ret_first ? txs_p2_stays : txs_ret_stays;
  assign txs_ret_write = sfb_rd_valid & txs_ret_live & txs_landing_stays;

  // choice of the next flit
  wire txs_can_read;
  wire txs_buf_free;
  wire txs_pick_allow;
  wire txs_replay_go;
  wire [NS-1:0] txs_stack_ready;
  wire txs_pick_valid;
  wire [STW-1:0] txs_pick_stack;
  wire [NS-1:0] txs_credit_ok;
  wire txs_take;
  wire txs_alloc;
  wire [EW-1:0] txs_pick_entry;

  assign txs_can_read = (txs_rd_wait_q == 2'd0) & sfb_rd_ready;
  assign txs_buf_free = ~(&txs_buf_valid_q) | rply_replay_start;
  assign txs_pick_allow = txs_enable & txs_buf_free & ~rply_replay_valid & ~rply_full & ~txs_ct_lock_q;
  assign txs_replay_go = txs_enable & txs_buf_free & rply_replay_valid & txs_can_read;

  // A stack with a queued flit is a candidate whether or not its head can be
  // read in this cycle. The round robin choice then waits for the read phase,
  // up to three cycles, and keeps the free buffer and the turn meanwhile.
  generate
    for (stack = 0; stack < NS; stack = stack + 1) begin : g_ready
      assign txs_stack_ready[stack] = txs_pick_allow & sfb_q_valid[stack];
    end
  endgenerate

  mrt_txs_drr #(
      .NUM_STACKS(NUM_STACKS)
  ) u_drr (
      .clk              (clk),
      .rst_n            (rst_n),
      .txs_clear        (txs_clear),
      .cfg_drr_quantum  (cfg_drr_quantum),
      .lrx_cr_valid     (lrx_cr_valid),
      .lrx_cr_stack     (lrx_cr_stack),
      .lrx_cr_count     (lrx_cr_count),
      .drr_ready        (txs_stack_ready),
      .drr_take         (txs_take),
      .drr_charge       (txs_ct_push),
      .drr_charge_stack (txs_ct_stack),
      .drr_reserve      (txs_ct_state_q == CT_SEND),
      .drr_reserve_stack(txs_ct_stack),
      .drr_credit_ok    (txs_credit_ok),
      .drr_pick_valid   (txs_pick_valid),
      .drr_pick_stack   (txs_pick_stack)
  );

  wire [MRT_MAX_STACKS-1:0] txs_credit_ok_all;

  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_credit_pad
      if (stack < NS) begin : g_used
        assign txs_credit_ok_all[stack] = txs_credit_ok[stack];
      end else begin : g_unused
        assign txs_credit_ok_all[stack] = 1'b0;
      end
    end
  endgenerate

  assign txs_pick_entry = txs_q_head_all[EW*txs_pick_stack+:EW];
  assign txs_take = txs_pick_valid & txs_can_read;
  assign txs_alloc = txs_replay_go | txs_take;

  assign txs_q_pop = txs_take;
  assign txs_q_stack = txs_pick_stack;
  assign txs_push_valid = txs_take | txs_ct_push;
  assign txs_push_entry = txs_ct_push ? sfb_ct_entry : txs_pick_entry;
  assign txs_push_stack = txs_ct_push ? txs_ct_stack : txs_pick_stack;
  assign txs_replay_pop = txs_replay_go;
  assign txs_rd_valid = txs_replay_go | txs_take;
  assign txs_rd_entry = txs_replay_go ? rply_replay_entry : txs_pick_entry;

  // buffer bookkeeping
  reg [BUFFERS-1:0] txs_buf_valid_next;
  reg txs_head_next;
  reg txs_alloc_buf;

  always @(*) begin
    txs_buf_valid_next = txs_buf_valid_q;
    txs_head_next = txs_head_q;
    if (txs_release) begin
      txs_buf_valid_next[txs_head_q] = 1'b0;
      txs_head_next = ~txs_head_q;
    end
    if (txs_takeback) begin
      txs_buf_valid_next = txs_keep_head ? (txs_buf_valid_next & (2'b01 << txs_head_next)) : 2'b00;
    end
    txs_alloc_buf = txs_buf_valid_next[txs_head_next] ? ~txs_head_next : txs_head_next;
    if (txs_alloc) begin
      txs_buf_valid_next[txs_alloc_buf] = 1'b1;
    end
    if (txs_ct_taken) begin
      txs_buf_valid_next[txs_head_q] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_buf_valid_q  <= 2'b00;
      txs_head_q       <= 1'b0;
      txs_buf_replay_q <= 2'b00;
    end else begin
      txs_buf_valid_q <= txs_buf_valid_next;
      txs_head_q      <= txs_head_next;
      if (txs_alloc) begin
        txs_buf_replay_q[txs_alloc_buf] <= txs_replay_go;
      end else if (txs_ct_enter) begin
        txs_buf_replay_q[txs_head_q] <= 1'b0;
      end
    end
  end

  genvar buffer;
  genvar beat;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buf
      wire txs_fill_new;
      wire txs_fill_ret;
      wire txs_fill_ct;

      assign txs_fill_new = txs_alloc & (txs_alloc_buf == buffer);
      assign txs_fill_ret = txs_ret_write & (txs_ret_buf == buffer);
      assign txs_fill_ct  = txs_ct_write & (txs_head_q == buffer);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          txs_buf_have_q[4*buffer+:4] <= 4'b0000;
          txs_buf_seq_q[buffer] <= {SW{1'b0}};
          txs_buf_stack_q[buffer] <= STACK_ZERO;
        end else if (txs_fill_new) begin
          txs_buf_have_q[4*buffer+:4] <= 4'b0000;
          txs_buf_seq_q[buffer] <= txs_replay_go ? rply_replay_seq : rply_next_seq;
          txs_buf_stack_q[buffer] <= txs_replay_go ? rply_replay_stack : txs_pick_stack;
        end else if (txs_fill_ret) begin
          txs_buf_have_q[4*buffer+:4] <= txs_buf_have_q[4*buffer+:4] | (4'b0001 << sfb_rd_idx);
        end else if (txs_fill_ct && txs_ct_enter) begin
          txs_buf_have_q[4*buffer+:4] <= 4'b0001;
          txs_buf_seq_q[buffer] <= rply_next_seq;
          txs_buf_stack_q[buffer] <= sfb_rd_data[MRT_HDR_STACK_LSB+:STW];
        end else if (txs_fill_ct) begin
          txs_buf_have_q[4*buffer+:4] <= txs_buf_have_q[4*buffer+:4] | (4'b0001 << sfb_rd_idx);
        end
      end

      for (beat = 0; beat < MRT_BEATS; beat = beat + 1) begin : g_beat
        always @(posedge clk) begin
          if ((txs_fill_ret || txs_fill_ct) && (sfb_rd_idx == beat)) begin
            txs_buf_data_q[4*buffer+beat] <= sfb_rd_data;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_rd_wait_q    <= 2'd0;
      txs_rd_p1_live_q <= 1'b0;
      txs_rd_p1_buf_q  <= 1'b0;
      txs_rd_p2_live_q <= 1'b0;
      txs_rd_p2_buf_q  <= 1'b0;
      txs_ret_live_q   <= 1'b0;
      txs_ret_buf_q    <= 1'b0;
    end else begin
      // one read in four cycles, as the sfb returns four beats per read
      if (txs_rd_valid) begin
        txs_rd_wait_q <= RD_GAP;
      end else if (txs_rd_wait_q != 2'd0) begin
        txs_rd_wait_q <= txs_rd_wait_q - 1'b1;
      end
      txs_rd_p1_live_q <= txs_rd_valid;
      txs_rd_p1_buf_q  <= txs_alloc_buf;
      txs_rd_p2_live_q <= txs_rd_p1_live_q & txs_p1_stays;
      txs_rd_p2_buf_q  <= txs_rd_p1_buf_q;
      if (sfb_rd_valid && txs_ret_first) begin
        txs_ret_live_q <= txs_rd_p2_live_q & txs_p2_stays;
        txs_ret_buf_q  <= txs_rd_p2_buf_q;
      end else begin
        txs_ret_live_q <= txs_ret_live_q & txs_ret_stays;
      end
    end
  end

  // skip interval, in beats since the last skip set
  reg [IW-1:0] txs_skip_count_q;
  wire txs_skip_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_skip_count_q <= {IW{1'b0}};
    end else if (txs_clear || (ftx_beat_ready && (txs_beat_kind == MRT_TXK_SKIP))) begin
      txs_skip_count_q <= {IW{1'b0}};
    end else if (ftx_beat_ready && (txs_beat_kind == MRT_TXK_FLIT) &&
                 (txs_skip_count_q != SKIP_COUNT_MAX)) begin
      txs_skip_count_q <= txs_skip_count_q + 1'b1;
    end
  end

  assign txs_skip_due = (txs_skip_count_q >= cfg_skip_interval) &
      ~((txs_out_kind_q == MRT_TXK_SKIP) & txs_out_taken);

  // credit field: next stack whose count changed since it was last sent
  reg [CW-1:0] txs_cr_last_q[0:MRT_MAX_STACKS-1];
  reg [STW-1:0] txs_cr_turn_q;
  reg [STW-1:0] txs_cr_sel_stack_q;
  reg [CW-1:0] txs_cr_sel_count_q;
  reg [STW-1:0] txs_cr_scan;
  reg [STW-1:0] txs_cr_pick;
  reg txs_cr_found;
  integer offset;

  always @(*) begin
    txs_cr_scan  = txs_cr_turn_q;
    txs_cr_pick  = stack_after(txs_cr_turn_q);
    txs_cr_found = 1'b0;
    for (offset = 0; offset < NS; offset = offset + 1) begin
      txs_cr_scan = stack_after(txs_cr_scan);
      if (!txs_cr_found &&
          (txs_cr_count_all[CW*txs_cr_scan+:CW] != txs_cr_last_q[txs_cr_scan])) begin
        txs_cr_pick  = txs_cr_scan;
        txs_cr_found = 1'b1;
      end
    end
  end

  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < MRT_MAX_STACKS; slot = slot + 1) begin
        txs_cr_last_q[slot] <= {CW{1'b0}};
      end
      txs_cr_turn_q      <= LAST_STACK;
      txs_cr_sel_stack_q <= STACK_ZERO;
      txs_cr_sel_count_q <= {CW{1'b0}};
    end else if (txs_clear) begin
      for (slot = 0; slot < MRT_MAX_STACKS; slot = slot + 1) begin
        txs_cr_last_q[slot] <= {CW{1'b0}};
      end
      txs_cr_turn_q      <= LAST_STACK;
      txs_cr_sel_stack_q <= STACK_ZERO;
      txs_cr_sel_count_q <= {CW{1'b0}};
    end else begin
      if (txs_hdr_taken) begin
        txs_cr_last_q[txs_out_data_q[MRT_HDR_CRSTACK_LSB+:STW]] <=
            txs_out_data_q[MRT_HDR_CRCOUNT_LSB+:CW];
        txs_cr_turn_q <= txs_out_data_q[MRT_HDR_CRSTACK_LSB+:STW];
      end
      txs_cr_sel_stack_q <= txs_cr_pick;
      txs_cr_sel_count_q <= txs_cr_count_all[CW*txs_cr_pick+:CW];
    end
  end

  // one NAK header per request: after one is sent, the request must drop
  // before the flag goes out again
  reg  txs_nak_armed_q;
  wire txs_nak_flag;

  assign txs_nak_flag = lrx_nak_req & txs_nak_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_nak_armed_q <= 1'b1;
    end else begin
      txs_nak_armed_q <= ~lrx_nak_req |
          (txs_nak_armed_q & ~(txs_hdr_taken & txs_out_data_q[MRT_HDR_NAK_BIT]));
    end
  end

  // what the beat register loads
  wire txs_load_next;
  wire txs_load_start;
  wire [MRT_BEAT_IDX_W-1:0] txs_load_idx;
  wire txs_head_first;
  wire txs_flit_ready;
  reg [MRT_TXKIND_W-1:0] txs_start_kind;
  reg [UNIT_W-1:0] txs_start_unit;

  assign txs_load_next = txs_out_taken & txs_out_flit & (txs_out_idx_q != IDX_LAST);
  assign txs_load_start = txs_enable & ~txs_load_next &
      ((txs_out_kind_q == MRT_TXK_IDLE) | txs_out_taken | txs_out_start);
  assign txs_load_idx = txs_load_next ? txs_out_idx_q + 1'b1 : IDX_FIRST;
  assign txs_release = txs_load_next & (txs_out_idx_q == IDX_BEFORE_LAST) &
      (txs_out_unit_q != UNIT_NOP);

  assign txs_head_first = txs_buf_have_q[{txs_head_q, IDX_FIRST}] |
      (txs_ret_write & txs_ret_first & (txs_ret_buf == txs_head_q));
  assign txs_flit_ready = txs_buf_valid_q[txs_head_q] & ~txs_takeback & txs_head_first;

  // No NOP while a flit is chosen, waits for the read phase or is being read,
  // or while a replay is pending. A NOP would hold the slot for a whole flit
  // time, so the wire waits on skip sets instead, and a NOP never announces a
  // sequence number out of order.
  wire txs_slot_free;

  assign txs_slot_free = ~(|txs_buf_valid_q) & ~txs_pick_valid & ~rply_replay_valid & ~rply_replay_start;

  // hold for a landing flit
  // While the far receiver has a flit for us that we could send at once, no
  // NOP starts and the slot waits on skip sets. After a hold that ended
  // without a flit we let one NOP through whenever the ACK, a NAK or a credit
  // count has news, so back-to-back holds of dropped flits cannot starve them.
  localparam [SW-1:0] ACK_AFTER_CLEAR = {SW{1'b1}};

  reg [SW-1:0] txs_ack_sent_q;
  reg txs_news_q;
  reg txs_hold_q;
  reg txs_hold_owed_q;
  wire txs_hold_want;
  wire txs_hold;

  assign txs_hold_want = lrx_hold_valid & txs_credit_ok_all[lrx_hold_stack] & ~rply_full & txs_slot_free;
  assign txs_hold = txs_hold_want & ~(txs_hold_owed_q & txs_news_q);
  assign txs_nop_ok = txs_slot_free & ~txs_hold & ~txs_ct_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_ack_sent_q  <= ACK_AFTER_CLEAR;
      txs_news_q      <= 1'b0;
      txs_hold_q      <= 1'b0;
      txs_hold_owed_q <= 1'b0;
    end else if (txs_clear || !txs_enable) begin
      txs_ack_sent_q  <= ACK_AFTER_CLEAR;
      txs_news_q      <= 1'b0;
      txs_hold_q      <= 1'b0;
      txs_hold_owed_q <= 1'b0;
    end else begin
      if (txs_hdr_taken) begin
        txs_ack_sent_q <= txs_out_data_q[MRT_HDR_ACK_LSB+:MRT_HDR_ACK_W];
      end
      txs_news_q <= (lrx_ack_seq != txs_ack_sent_q) | txs_cr_found | txs_nak_flag;
      txs_hold_q <= txs_hold_want;
      if (txs_hold_q && !txs_hold_want && txs_slot_free) begin
        txs_hold_owed_q <= 1'b1;
      end else if (txs_hdr_taken) begin
        txs_hold_owed_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (txs_skip_due) begin
      txs_start_kind = MRT_TXK_SKIP;
      txs_start_unit = UNIT_NOP;
    end else if (txs_flit_ready) begin
      txs_start_kind = MRT_TXK_FLIT;
      txs_start_unit = txs_buf_replay_q[txs_head_q] ? UNIT_REPLAY : UNIT_NEW;
    end else if (txs_ct_go) begin
      txs_start_kind = MRT_TXK_FLIT;
      txs_start_unit = UNIT_CT;
    end else if (txs_nop_ok) begin
      txs_start_kind = MRT_TXK_FLIT;
      txs_start_unit = UNIT_NOP;
    end else begin
      txs_start_kind = MRT_TXK_SKIP;
      txs_start_unit = UNIT_NOP;
    end
  end

  // beat source: NOP pattern, the head buffer or the beat landing now
  wire txs_src_nop;
  wire txs_src_zero;
  wire txs_src_landing;
  wire [BW-1:0] txs_src_beat;
  wire [BW-1:0] txs_nop_beat;
  wire [HW-1:0] txs_new_hdr;
  wire [BW-1:0] txs_beat_next;

  assign txs_src_nop = txs_load_next ? (txs_out_unit_q == UNIT_NOP) : ~(txs_flit_ready | txs_ct_go);
  assign txs_src_landing = txs_ret_write & (txs_ret_buf == txs_head_q) & (sfb_rd_idx == txs_load_idx);
  assign txs_nop_beat = (txs_load_idx == IDX_LAST) ?
      {{(BW - CRC_LSB - CRC_W) {1'b0}}, MRT_CRC_NOP_BASE, {CRC_LSB{1'b0}}} : {BW{1'b0}};
  assign txs_src_beat = (txs_src_nop | txs_src_zero) ? txs_nop_beat :
      (txs_src_landing ? sfb_rd_data : txs_buf_data_q[{txs_head_q, txs_load_idx}]);

  assign txs_new_hdr[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W] = txs_src_nop ? MRT_TYPE_NOP : MRT_TYPE_PAYLOAD;
  assign txs_new_hdr[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W] = txs_src_nop ? STACK_ZERO :
      txs_buf_stack_q[txs_head_q];
  assign txs_new_hdr[MRT_HDR_SEQ_LSB+:MRT_HDR_SEQ_W] = txs_src_nop ? rply_next_seq :
      txs_buf_seq_q[txs_head_q];
  assign txs_new_hdr[MRT_HDR_ACK_LSB+:MRT_HDR_ACK_W] = lrx_ack_seq;
  assign txs_new_hdr[MRT_HDR_NAK_BIT] = txs_nak_flag;
  assign txs_new_hdr[MRT_HDR_CRSTACK_LSB+:MRT_HDR_CRSTACK_W] = txs_cr_sel_stack_q;
  assign txs_new_hdr[MRT_HDR_CRCOUNT_LSB+:MRT_HDR_CRCOUNT_W] = txs_cr_sel_count_q;
  assign txs_new_hdr[MRT_HDR_RSVD_BIT] = 1'b0;

  reg [HW-1:0] txs_old_hdr_q;
  reg [CRC_W-1:0] txs_delta_q;

  // A cut-through flit that does not pass at its last beat carries the
  // complement of our own CRC instead of the received field. Both get the
  // header delta, which moves our CRC of the received bytes to the bytes sent.
  reg [CRC_W-1:0] txs_ct_crc_q;
  wire [CRC_W-1:0] txs_crc_field;

  assign txs_crc_field = (txs_ct_last & ~txs_ct_pass) ? ~txs_ct_crc_q : txs_src_beat[CRC_LSB+:CRC_W];

  assign txs_beat_next = (txs_load_idx == IDX_FIRST) ? {txs_src_beat[BW-1:HW], txs_new_hdr} :
      ((txs_load_idx == IDX_LAST) ?
      {txs_src_beat[BW-1:CRC_LSB+CRC_W], txs_crc_field ^ txs_delta_q,
       txs_src_beat[CRC_LSB-1:0]} : txs_src_beat);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_out_kind_q <= MRT_TXK_IDLE;
      txs_out_idx_q  <= IDX_FIRST;
      txs_out_unit_q <= UNIT_NOP;
    end else if (!txs_enable) begin
      txs_out_kind_q <= MRT_TXK_IDLE;
      txs_out_idx_q  <= IDX_FIRST;
      txs_out_unit_q <= UNIT_NOP;
    end else if (txs_load_next) begin
      txs_out_idx_q <= txs_load_idx;
    end else if (txs_load_start) begin
      txs_out_kind_q <= txs_start_kind;
      txs_out_idx_q  <= IDX_FIRST;
      txs_out_unit_q <= txs_start_unit;
    end
  end

  always @(posedge clk) begin
    if (txs_load_next || txs_load_start) begin
      txs_out_data_q <= txs_beat_next;
    end
    if (txs_load_start) begin
      txs_old_hdr_q <= txs_src_nop ? {HW{1'b0}} : txs_src_beat[HW-1:0];
    end
    if (txs_out_flit && (txs_out_idx_q == IDX_FIRST)) begin
      txs_delta_q <= crc_delta(txs_old_hdr_q ^ txs_out_data_q[HW-1:0]);
    end
  end

  // cut-through start
  // We arm while nothing else could use the slot, and the sfb then streams
  // the next flit that starts landing into the head buffer. The flit stays
  // a candidate while the rules hold and starts once beat 0 has been here
  // for two cycles (three when mrt_ftx takes it in the very next cycle at 8
  // lanes). That puts every later beat and the decision a cycle ahead of the
  // load that needs it, so beat 3 can carry the verdict.
  // A flit that lands at 8 lanes while we send at 16 comes in at half our
  // pace and waits five cycles instead, which lines its beat 3 up the same
  // way. The far port's width is registered first to keep it off the start
  // path, and it only changes while a hop retrains.
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] AGE_START = 3'd1;
  localparam [AGE_W-1:0] AGE_READY = 3'd2;
  localparam [AGE_W-1:0] AGE_LATE = 3'd3;
  localparam [AGE_W-1:0] AGE_SLOW = 3'd5;
  localparam [AGE_W-1:0] AGE_MAX = AGE_SLOW;

  reg [AGE_W-1:0] txs_ct_age_q;
  reg txs_ct_slow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_ct_slow_q <= 1'b0;
    end else begin
      txs_ct_slow_q <= trn_far_width8 & ~txs_width8;
    end
  end

  localparam EARLY = MRT_BEATS - 1;

  reg [EARLY-1:0] txs_ct_loaded_q;
  reg [EARLY-1:0] txs_ct_sent_q;
  reg txs_ct_last_data_q;
  reg txs_ct_abort_q;
  reg [CRC_W-1:0] txs_ct_part_q[0:MRT_BEATS-1];
  wire [MRT_BEATS-1:0] txs_ct_have;
  wire [MRT_BEATS-1:0] txs_ct_used;
  wire [MRT_HDR_TYPE_W-1:0] txs_ct_type;
  wire txs_ct_other;
  wire txs_ct_arm;
  wire txs_ct_pend_ok;
  wire txs_ct_age_ok;
  wire txs_ct_end;
  wire txs_ct_stop;
  wire txs_ct_event;
  wire txs_ct_intact;
  wire txs_ct_start_load;
  wire txs_ct_beat_load;
  wire txs_ct_data_ok;
  wire [BW-1:0] txs_ct_masked;
  wire [CRC_W-1:0] txs_ct_crc_next;

  assign txs_ct_have = txs_buf_have_q[4*txs_head_q+:4];
  assign txs_ct_type = txs_buf_data_q[{txs_head_q, IDX_FIRST}][MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W];
  assign txs_ct_stack = txs_buf_stack_q[txs_head_q];
  assign txs_ct_other = |(sfb_q_valid & txs_credit_ok);
  assign txs_ct_stop = ~txs_enable | txs_clear;

  assign txs_ct_arm = cfg_ct_en & trn_nbr_null_ok & ~txs_ct_stop & txs_slot_free & ~rply_full;

  // Before the decision the far receiver's hold tells us the flit is a
  // payload flit at its E with upstream credit. After it, the sfb does.
  assign txs_ct_pend_ok = cfg_ct_en & trn_nbr_null_ok & ~txs_ct_stop & ~rply_replay_valid &
      ~rply_replay_start & ~rply_full & ~txs_ct_other &
      (txs_ct_type == MRT_TYPE_PAYLOAD) &
      txs_credit_ok_all[txs_ct_stack] &
      (sfb_ct_decided ? sfb_ct_clean :
       (sfb_ct_first & lrx_hold_valid & (lrx_hold_stack == txs_ct_stack)));

  assign txs_ct_age_ok = (txs_width8 & ~ftx_beat_ready) ? (txs_ct_age_q >= AGE_LATE) :
      (txs_ct_age_q >= (txs_ct_slow_q ? AGE_SLOW : AGE_READY));
  assign txs_ct_ready = (txs_ct_state_q == CT_PEND) & txs_ct_pend_ok;
  assign txs_ct_go = txs_ct_ready & txs_ct_age_ok;

  // stream beats, each taken once
  assign txs_ct_enter = (txs_ct_state_q == CT_IDLE) & txs_ct_want & sfb_ct_valid &
      (sfb_rd_idx == IDX_FIRST) & txs_ct_arm & ~txs_alloc;
  assign txs_ct_write = sfb_ct_valid & txs_ct_want & (txs_ct_enter |
      ((txs_ct_state_q != CT_IDLE) & ~txs_ct_have[sfb_rd_idx]));

  // beats on the wire
  assign txs_ct_taken = txs_hdr_taken & (txs_out_unit_q == UNIT_CT);
  assign txs_ct_start_load = txs_load_start & ~txs_skip_due & ~txs_flit_ready & txs_ct_go;
  assign txs_ct_beat_load = txs_load_next & (txs_out_unit_q == UNIT_CT);
  assign txs_ct_data_ok = (txs_load_idx == IDX_LAST) ? txs_ct_last_data_q : txs_ct_have[txs_load_idx];
  assign txs_src_zero = txs_ct_beat_load & ~txs_ct_data_ok;

  // last beat
  // A NAK, timeout or replay start in the cycle that loads beat 3 spoils the
  // verdict too, so it goes from the inputs straight into txs_ct_pass. The
  // same inputs already reach the ring push and the CRC field select through
  // txs_withdraw and txs_load_next, a longer path, so no input path grows.
  assign txs_ct_event = (lrx_rxack_valid & lrx_rxack_nak) | lrx_timeout | rply_replay_start;
  assign txs_ct_last = txs_ct_beat_load & (txs_out_idx_q == IDX_BEFORE_LAST);
  assign txs_ct_intact = sfb_ct_decided & sfb_ct_clean & (&txs_ct_sent_q) &
      txs_ct_last_data_q & ~txs_ct_abort_q;
  assign txs_ct_pass = txs_ct_intact & ~txs_ct_event & ~txs_ct_stop;
  assign txs_ct_push = txs_ct_last & txs_ct_pass;
  assign txs_ct_end = ((txs_ct_state_q == CT_PEND) & ~txs_ct_taken & (~txs_ct_pend_ok | txs_ct_stop)) |
      ((txs_ct_state_q == CT_SEND) & (txs_ct_last | txs_ct_stop));

  // slot lock
  // A stream locks the round robin only once it owns the slot: its first
  // beat is loaded, or the sfb holds its flit out of the queue after a clean
  // decision. Until then a flit that turns up in a queue is picked at once
  // and the stream ends, which it would anyway since the start rules fail.
  // A held flit returns to the head of its queue in the cycle after the
  // stream ends, so the lock lasts that cycle too and no pop meets the push.
  // The sfb may also hold a flit it decides in the very cycle the stream
  // ends, which needs the flit next in line with its last beat in, so we
  // lock that cycle as well. The lock is a register to keep the stream state
  // off the pick path.
  wire txs_ct_held;
  wire txs_ct_may_hold;
  wire txs_ct_lock_next;

  assign txs_ct_held = sfb_ct_decided & sfb_ct_clean;
  assign txs_ct_may_hold = ~sfb_ct_decided & sfb_ct_first &
      (txs_ct_have[IDX_LAST] | (txs_ct_state_q == CT_SEND));
  assign txs_ct_lock_next = (txs_ct_state_q != CT_IDLE) & (txs_ct_end ?
      ((txs_ct_held & ~txs_ct_push) | txs_ct_may_hold) :
      (txs_ct_lock_q | txs_ct_start_load | txs_ct_held));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_ct_state_q <= CT_IDLE;
      txs_ct_lock_q  <= 1'b0;
      txs_ct_want    <= 1'b0;
      txs_ct_good    <= 1'b0;
      txs_ct_abort_q <= 1'b0;
      txs_ct_age_q   <= {AGE_W{1'b0}};
    end else begin
      txs_ct_lock_q <= txs_ct_lock_next;
      txs_ct_good   <= txs_ct_push;
      case (txs_ct_state_q)
        CT_IDLE: begin
          if (txs_ct_enter) txs_ct_state_q <= CT_PEND;
          txs_ct_want <= txs_ct_arm;
        end
        CT_PEND: begin
          if (txs_ct_taken) txs_ct_state_q <= CT_SEND;
          else if (txs_ct_end) txs_ct_state_q <= CT_IDLE;
          txs_ct_want <= ~txs_ct_end;
        end
        default: begin
          if (txs_ct_end) txs_ct_state_q <= CT_IDLE;
          txs_ct_want <= ~txs_ct_end;
        end
      endcase
      if (txs_ct_taken) begin
        txs_ct_abort_q <= 1'b0;
      end else if (txs_ct_event) begin
        txs_ct_abort_q <= 1'b1;
      end
      if (txs_ct_enter) begin
        txs_ct_age_q <= AGE_START;
      end else if (txs_ct_age_q != AGE_MAX) begin
        txs_ct_age_q <= txs_ct_age_q + 1'b1;
      end
    end
  end

  // what went out, for the CRC and the verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_ct_loaded_q    <= {EARLY{1'b0}};
      txs_ct_sent_q      <= {EARLY{1'b0}};
      txs_ct_last_data_q <= 1'b0;
    end else begin
      if (txs_ct_enter) begin
        txs_ct_loaded_q <= {EARLY{1'b0}};
        txs_ct_sent_q   <= {EARLY{1'b0}};
      end else if (txs_ct_start_load) begin
        txs_ct_loaded_q[IDX_FIRST] <= 1'b1;
        txs_ct_sent_q[IDX_FIRST]   <= txs_ct_have[IDX_FIRST];
      end else if (txs_ct_beat_load && (txs_load_idx != IDX_LAST)) begin
        txs_ct_loaded_q[txs_load_idx] <= 1'b1;
        txs_ct_sent_q[txs_load_idx]   <= txs_ct_data_ok;
      end
      txs_ct_last_data_q <= txs_ct_have[IDX_LAST];
    end
  end

  // Beat terms are taken as the stream writes each beat. The sum is
  // registered every cycle from the beats that went out or will go out, so
  // in the cycle beat 3 is loaded it holds what the flit carried.
  assign txs_ct_masked = (sfb_rd_idx == IDX_LAST) ? {{(BW - CRC_LSB) {1'b0}}, sfb_rd_data[CRC_LSB-1:0]} :
      sfb_rd_data;

  genvar ct_beat;
  generate
    for (ct_beat = 0; ct_beat < MRT_BEATS; ct_beat = ct_beat + 1) begin : g_ct_part
      always @(posedge clk) begin
        if (txs_ct_write && (sfb_rd_idx == ct_beat)) begin
          txs_ct_part_q[ct_beat] <= crc_beat(txs_ct_masked);
        end
      end

      if (ct_beat < EARLY) begin : g_early
        assign txs_ct_used[ct_beat] = txs_ct_loaded_q[ct_beat] ? txs_ct_sent_q[ct_beat] :
            txs_ct_have[ct_beat];
      end else begin : g_last
        assign txs_ct_used[ct_beat] = txs_ct_have[ct_beat];
      end
    end
  endgenerate

  assign txs_ct_crc_next = CRC_ZERO_FLIT ^ crc_move(
      BEAT0_COLS, txs_ct_used[0] ? txs_ct_part_q[0] : {CRC_W{1'b0}}
  ) ^ crc_move(
      BEAT1_COLS, txs_ct_used[1] ? txs_ct_part_q[1] : {CRC_W{1'b0}}
  ) ^ crc_move(
      BEAT2_COLS, txs_ct_used[2] ? txs_ct_part_q[2] : {CRC_W{1'b0}}
  ) ^ crc_move(
      BEAT3_COLS, txs_ct_used[3] ? txs_ct_part_q[3] : {CRC_W{1'b0}}
  );

  always @(posedge clk) begin
    txs_ct_crc_q <= txs_ct_crc_next;
  end

  // A new flit taken back before its first beat left goes out later as a
  // replay, so a first transmission is told by its sequence number instead:
  // it is the oldest one that has not been on the wire yet.
  reg [SW-1:0] txs_fresh_seq_q;
  wire [SW-1:0] txs_out_seq;
  wire txs_out_first;

  assign txs_out_seq = txs_out_data_q[MRT_HDR_SEQ_LSB+:MRT_HDR_SEQ_W];
  assign txs_out_first = txs_hdr_taken & (txs_out_unit_q != UNIT_NOP) & (txs_out_unit_q != UNIT_CT) &
      ((txs_out_unit_q == UNIT_NEW) | (txs_out_seq == txs_fresh_seq_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_fresh_seq_q <= {SW{1'b0}};
    end else if (txs_clear) begin
      txs_fresh_seq_q <= {SW{1'b0}};
    end else if (txs_out_first) begin
      txs_fresh_seq_q <= txs_out_seq + 1'b1;
    end else if (txs_ct_push) begin
      txs_fresh_seq_q <= txs_buf_seq_q[txs_head_q] + 1'b1;
    end
  end

  // events, one cycle after the first beat is taken
  reg txs_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txs_enable_q  <= 1'b0;
      txs_nak_sent  <= 1'b0;
      txs_ev_flit   <= 1'b0;
      txs_ev_nop    <= 1'b0;
      txs_ev_replay <= 1'b0;
      txs_ev_ct_good <= 1'b0;
      txs_ev_ct_null <= 1'b0;
    end else begin
      txs_enable_q  <= txs_enable;
      txs_nak_sent  <= txs_hdr_taken & txs_out_data_q[MRT_HDR_NAK_BIT];
      txs_ev_flit   <= txs_out_first | txs_ct_push;
      txs_ev_nop    <= txs_hdr_taken & (txs_out_unit_q == UNIT_NOP);
      txs_ev_replay <= txs_hdr_taken & (txs_out_unit_q == UNIT_REPLAY) & ~txs_out_first;
      txs_ev_ct_good <= txs_ct_push;
      txs_ev_ct_null <= txs_ct_last & ~txs_ct_pass;
    end
  end

  assign txs_rewind = txs_enable_q & ~txs_enable;

endmodule
