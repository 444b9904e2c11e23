// Link receive of one port. We check the framing of every closing beat, run
// the CRC beside mrt_fdec and decide each flit against the expected sequence
// number E: commit, drop as duplicate, or drop with a NAK. A clean flit is
// decided in its verdict cycle, two cycles after the closing beat. A flit
// that waits for its correction holds the flits behind it in a small queue,
// so decisions stay in arrival order and the queue drains one per cycle. The
// ACK sent back follows the flits the sfb has written, and the ACK, NAK and
// credit fields of every good flit go to this port's replay ring and
// transmit scheduler. A closing beat that mrt_port marked too early gets no
// decision, only a framing event with a NAK. A nullified flit (CRC field
// complemented) is dropped without a NAK and leaves E and the NAK state
// alone, and only its ACK, NAK and credit fields are used, as from a NOP.
module mrt_lrx (
    clk,
    rst_n,
    lrx_enable,
    lrx_clear,
    rxeb_rd_valid,
    rxeb_rd_tag,
    rxeb_rd_data,
    fdec_verdict_valid,
    fdec_clean,
    fdec_fixable,
    fdec_fix_valid,
    fdec_fix_bytes,
    fdec_fix_values,
    fdec_fix_count,
    lrx_commit_valid,
    lrx_commit_keep,
    lrx_commit_stack,
    lrx_commit_fix,
    lrx_commit_fix_bytes,
    lrx_commit_fix_values,
    lrx_commit_fix_hdr,
    sfb_credit_ok,
    sfb_commit_done,
    lrx_ack_seq,
    lrx_nak_req,
    lrx_nak_state,
    txs_nak_sent,
    lrx_cr_valid,
    lrx_cr_stack,
    lrx_cr_count,
    lrx_rxack_valid,
    lrx_rxack_seq,
    lrx_rxack_nak,
    cfg_replay_timeout,
    rply_outstanding,
    rply_progress,
    lrx_timeout,
    lrx_good_flit,
    lrx_progress,
    lrx_commit_progress,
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
    lrx_duplicate,
    lrx_nullified,
    lrx_err_hdr,
    lrx_corrected_count,
    lrx_fix_lane_valid,
    lrx_fix_lane,
    lrx_hold_valid,
    lrx_hold_stack
);

  parameter NUM_STACKS = 4;

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "mrt_defs.vh"
  `include "mrt_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The header fields stay 8 bits wide, and a narrower sequence number takes
  // their low bits, so the proofs can wrap the sequence space in a few flits.
  parameter SEQ_W = MRT_SEQ_W;

  localparam IDX_W = MRT_BEAT_IDX_W;
  localparam [IDX_W-1:0] IDX_FIRST = 2'd0;
  localparam [IDX_W-1:0] IDX_CLOSE = 2'd3;
  localparam [SEQ_W-1:0] ACK_AFTER_CLEAR = {SEQ_W{1'b1}};
  localparam [MRT_MAX_STACKS-1:0] STACK_LEGAL = (1 << NUM_STACKS) - 1;
  localparam TIMER_W = MRT_REPLAY_TIMEOUT_W;
  localparam CRC_W = MRT_CRC_W;
  localparam PEND_SLOTS = MRT_LAND_SLOTS;
  localparam PEND_SLOT_W = MRT_LAND_SLOT_W;
  localparam PEND_PTR_W = PEND_SLOT_W + 1;
  localparam [PEND_PTR_W-1:0] PEND_ONE = 1;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_LIMIT = 4'd11;
  localparam HOLD_HDR_W = MRT_HDR_SEQ_LSB + SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire lrx_enable;
  input wire lrx_clear;

  // beat stream
  input wire rxeb_rd_valid;
  input wire [MRT_TAG_W-1:0] rxeb_rd_tag;
  input wire [MRT_BEAT_W-1:0] rxeb_rd_data;

  // verdict
  input wire fdec_verdict_valid;
  input wire fdec_clean;
  input wire fdec_fixable;
  input wire fdec_fix_valid;
  input wire [MRT_FIX_W-1:0] fdec_fix_bytes;
  input wire [MRT_FIX_W-1:0] fdec_fix_values;
  input wire [MRT_FIX_COUNT_W-1:0] fdec_fix_count;

  // sfb
  output wire lrx_commit_valid;
  output wire lrx_commit_keep;
  output wire [MRT_STACK_W-1:0] lrx_commit_stack;
  output wire lrx_commit_fix;
  output wire [MRT_FIX_W-1:0] lrx_commit_fix_bytes;
  output wire [MRT_FIX_W-1:0] lrx_commit_fix_values;
  output wire [MRT_HDR_W-1:0] lrx_commit_fix_hdr;
  input wire [NUM_STACKS-1:0] sfb_credit_ok;
  input wire sfb_commit_done;

  // txs and rply of this port
  output reg [SEQ_W-1:0] lrx_ack_seq;
  output reg lrx_nak_req;
  output reg lrx_nak_state;
  input wire txs_nak_sent;
  output wire lrx_cr_valid;
  output wire [MRT_STACK_W-1:0] lrx_cr_stack;
  output wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count;
  output wire lrx_rxack_valid;
  output wire [SEQ_W-1:0] lrx_rxack_seq;
  output wire lrx_rxack_nak;
  input wire [TIMER_W-1:0] cfg_replay_timeout;
  input wire rply_outstanding;
  input wire rply_progress;
  output reg lrx_timeout;

  // events for mrt_trn and mrt_csr, one cycle after the decision
  output reg lrx_good_flit;
  output reg lrx_progress;
  // A commit is progress only while nothing waits for an ACK from this hop,
  // so the neighbor's own traffic cannot hide a flit that it keeps rejecting.
  output reg lrx_commit_progress;
  output reg lrx_nak_sent;
  output reg lrx_err_crc;
  output reg lrx_err_uncorrectable;
  output reg lrx_err_gap;
  output reg lrx_err_no_credit;
  output reg lrx_err_type;
  output reg lrx_err_stack;
  output reg lrx_err_credit;
  output reg lrx_err_nop_seq;
  output reg lrx_err_framing;
  output reg lrx_duplicate;
  output reg lrx_nullified;
  output reg [MRT_HDR_W-1:0] lrx_err_hdr;
  output reg [MRT_FIX_COUNT_W-1:0] lrx_corrected_count;
  output wire lrx_fix_lane_valid;
  output wire [MRT_BEAT_LANE_W-1:0] lrx_fix_lane;

  // landing flit for the far transmit port
  output reg lrx_hold_valid;
  output reg [MRT_STACK_W-1:0] lrx_hold_stack;

  // beat decode
  wire             lrx_flit_beat;
  wire [IDX_W-1:0] lrx_beat_idx;
  wire             lrx_first;
  wire             lrx_close;
  wire             lrx_early;

  assign lrx_flit_beat = rxeb_rd_valid & ~rxeb_rd_tag[MRT_TAG_SKIP];
  assign lrx_beat_idx  = rxeb_rd_tag[IDX_W-1:0];
  assign lrx_first     = lrx_flit_beat & (lrx_beat_idx == IDX_FIRST);
  assign lrx_close     = lrx_flit_beat & (lrx_beat_idx == IDX_CLOSE);
  assign lrx_early     = rxeb_rd_valid & (rxeb_rd_tag == MRT_TAG_EARLY_CLOSE);

  // framing
  // lrx_frame_run counts the flit beats 0, 1, 2 seen in order since the last
  // skip beat, closing beat or break, so a closing beat is well formed
  // exactly when it finds the count at 3.
  reg [IDX_W-1:0] lrx_frame_run;
  reg [MRT_HDR_W-1:0] lrx_hdr_held;

  // The beat stream starts wherever the elastic buffer head is when the hop
  // turns active, so closing beats before the first beat 0 of the active
  // period end a flit whose start was drained and are not decided.
  reg lrx_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_started <= 1'b0;
    end else if (!lrx_enable) begin
      lrx_started <= 1'b0;
    end else if (lrx_first) begin
      lrx_started <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_frame_run <= {IDX_W{1'b0}};
    end else if (!lrx_enable) begin
      lrx_frame_run <= {IDX_W{1'b0}};
    end else if (rxeb_rd_valid) begin
      if (lrx_first) begin
        lrx_frame_run <= 2'd1;
      end else if (lrx_flit_beat && !lrx_close && (lrx_beat_idx == lrx_frame_run)) begin
        lrx_frame_run <= lrx_frame_run + 1'b1;
      end else begin
        lrx_frame_run <= {IDX_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_hdr_held <= {MRT_HDR_W{1'b0}};
    end else if (lrx_first) begin
      lrx_hdr_held <= rxeb_rd_data[MRT_HDR_W-1:0];
    end
  end

  // CRC, in step with the verdict
  wire             lrx_crc_ok_s2;
  wire             lrx_crc_null_s2;
  wire [CRC_W-1:0] lrx_crc_diff_s2;

  mrt_lrx_crc u_crc (
      .clk            (clk),
      .rst_n          (rst_n),
      .lrx_crc_beat   (lrx_flit_beat),
      .lrx_crc_first  (lrx_first),
      .lrx_crc_close  (lrx_close),
      .lrx_crc_data   (rxeb_rd_data),
      .lrx_crc_ok_s2  (lrx_crc_ok_s2),
      .lrx_crc_null_s2(lrx_crc_null_s2),
      .lrx_crc_diff_s2(lrx_crc_diff_s2)
  );

  // closing beat to the decision
  reg                 lrx_close_s1;
  reg                 lrx_formed_s1;
  reg                 lrx_cut_s1;
  reg [MRT_HDR_W-1:0] lrx_hdr_s1;
  reg                 lrx_close_s2;
  reg                 lrx_formed_s2;
  reg                 lrx_cut_s2;
  reg [MRT_HDR_W-1:0] lrx_hdr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_close_s1  <= 1'b0;
      lrx_formed_s1 <= 1'b0;
      lrx_cut_s1    <= 1'b0;
      lrx_hdr_s1    <= {MRT_HDR_W{1'b0}};
      lrx_close_s2  <= 1'b0;
      lrx_formed_s2 <= 1'b0;
      lrx_cut_s2    <= 1'b0;
      lrx_hdr_s2    <= {MRT_HDR_W{1'b0}};
    end else begin
      lrx_close_s1 <= lrx_close;
      lrx_close_s2 <= lrx_close_s1;
      if (lrx_close) begin
        lrx_formed_s1 <= (lrx_frame_run == IDX_CLOSE);
        lrx_cut_s1    <= ~lrx_started;
        lrx_hdr_s1    <= lrx_hdr_held;
      end
      if (lrx_close_s1) begin
        lrx_formed_s2 <= lrx_formed_s1;
        lrx_cut_s2    <= lrx_cut_s1;
        lrx_hdr_s2    <= lrx_hdr_s1;
      end
    end
  end

  // too-early closing beat
  // mrt_port has already taken it out of the flit stream, so it ends no flit
  // and gets no decision. It counts only after a beat 0 of the active period.
  reg lrx_early_s1;
  reg lrx_early_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_early_s1 <= 1'b0;
      lrx_early_s2 <= 1'b0;
    end else begin
      lrx_early_s1 <= lrx_early & lrx_enable & lrx_started;
      lrx_early_s2 <= lrx_early_s1;
    end
  end

  // pending flits, in arrival order
  // A flit waits here while a correction ahead of it (or its own) is not
  // done. Every entry still has its undecided landing slot in the sfb, so the
  // queue is as deep as the landing ring.
  reg  [ PEND_PTR_W-1:0] lrx_pend_wr;
  reg  [ PEND_PTR_W-1:0] lrx_pend_rd;
  reg  [ PEND_SLOTS-1:0] lrx_pend_formed;
  reg  [ PEND_SLOTS-1:0] lrx_pend_cut;
  reg  [ PEND_SLOTS-1:0] lrx_pend_clean;
  reg  [ PEND_SLOTS-1:0] lrx_pend_wait;
  reg  [ PEND_SLOTS-1:0] lrx_pend_crc_ok;
  reg  [ PEND_SLOTS-1:0] lrx_pend_crc_null;
  reg  [ PEND_SLOTS-1:0] lrx_pend_early;
  reg  [  MRT_HDR_W-1:0] lrx_pend_hdr      [0:PEND_SLOTS-1];
  reg  [      CRC_W-1:0] lrx_pend_diff     [0:PEND_SLOTS-1];

  wire [PEND_SLOT_W-1:0] lrx_head_slot;
  wire                   lrx_head_valid;
  wire                   lrx_head_wait;
  wire                   lrx_head_ready;
  wire                   lrx_new_clean_s2;
  wire                   lrx_new_wait_s2;
  wire                   lrx_push_s2;
  wire                   lrx_pop;

  assign lrx_head_slot = lrx_pend_rd[PEND_SLOT_W-1:0];
  assign lrx_head_valid = lrx_pend_wr != lrx_pend_rd;
  assign lrx_head_wait = lrx_pend_wait[lrx_head_slot];
  assign lrx_new_clean_s2 = fdec_verdict_valid & fdec_clean;
  assign lrx_new_wait_s2 = fdec_verdict_valid & fdec_fixable;

  // correction check of the waiting head
  wire                       lrx_fix_done_s11;
  wire                       lrx_fix_rs_ok_s11;
  wire                       lrx_fix_crc_ok_s11;
  wire                       lrx_fix_crc_null_s11;
  wire [      MRT_HDR_W-1:0] lrx_fix_hdr_s11;
  wire [      MRT_FIX_W-1:0] lrx_fix_bytes_s11;
  wire [      MRT_FIX_W-1:0] lrx_fix_values_s11;
  wire [MRT_FIX_COUNT_W-1:0] lrx_fix_count_s11;
  wire                       lrx_fix_accept;

  mrt_lrx_fix u_fix (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fdec_fix_valid      (fdec_fix_valid),
      .fdec_fix_bytes      (fdec_fix_bytes),
      .fdec_fix_values     (fdec_fix_values),
      .fdec_fix_count      (fdec_fix_count),
      .lrx_fix_hdr         (lrx_pend_hdr[lrx_head_slot]),
      .lrx_fix_diff        (lrx_pend_diff[lrx_head_slot]),
      .lrx_fix_done_s11    (lrx_fix_done_s11),
      .lrx_fix_rs_ok_s11   (lrx_fix_rs_ok_s11),
      .lrx_fix_crc_ok_s11  (lrx_fix_crc_ok_s11),
      .lrx_fix_crc_null_s11(lrx_fix_crc_null_s11),
      .lrx_fix_hdr_s11     (lrx_fix_hdr_s11),
      .lrx_fix_bytes_s11   (lrx_fix_bytes_s11),
      .lrx_fix_values_s11  (lrx_fix_values_s11),
      .lrx_fix_count_s11   (lrx_fix_count_s11),
      .lrx_fix_accept      (lrx_fix_accept),
      .lrx_fix_lane_valid  (lrx_fix_lane_valid),
      .lrx_fix_lane        (lrx_fix_lane)
  );

  // The result of a waiting head comes exactly nine cycles after its
  // verdict, and every flit ahead of it is decided by then.
  assign lrx_head_ready = lrx_head_valid & (~lrx_head_wait | lrx_fix_done_s11);
  assign lrx_pop = lrx_head_ready;
  assign lrx_push_s2 = lrx_close_s2 & (lrx_head_valid | lrx_new_wait_s2);

  // The NAK of a too-early closing beat follows the decisions of the flits
  // that closed before it. With one of them still in the queue, we flag the
  // newest entry and raise the NAK at its decision. Several early closing
  // beats behind one flit give one NAK event, which is all NAK state keeps.
  wire [PEND_SLOT_W-1:0] lrx_tail_slot;
  wire                   lrx_tail_waits;
  wire                   lrx_early_held_s2;
  wire                   lrx_early_nak;

  assign lrx_tail_slot = lrx_pend_wr[PEND_SLOT_W-1:0] - 1'b1;
  assign lrx_tail_waits = lrx_head_valid & ~(lrx_pop & (lrx_pend_wr == lrx_pend_rd + PEND_ONE));
  assign lrx_early_held_s2 = lrx_early_s2 & lrx_tail_waits;
  assign lrx_early_nak = (lrx_early_s2 & ~lrx_tail_waits) | (lrx_pop & lrx_pend_early[lrx_head_slot]);

  integer pend_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_pend_wr       <= {PEND_PTR_W{1'b0}};
      lrx_pend_rd       <= {PEND_PTR_W{1'b0}};
      lrx_pend_formed   <= {PEND_SLOTS{1'b0}};
      lrx_pend_cut      <= {PEND_SLOTS{1'b0}};
      lrx_pend_clean    <= {PEND_SLOTS{1'b0}};
      lrx_pend_wait     <= {PEND_SLOTS{1'b0}};
      lrx_pend_crc_ok   <= {PEND_SLOTS{1'b0}};
      lrx_pend_crc_null <= {PEND_SLOTS{1'b0}};
      lrx_pend_early    <= {PEND_SLOTS{1'b0}};
    end else begin
      if (lrx_push_s2) begin
        lrx_pend_wr <= lrx_pend_wr + PEND_ONE;
        lrx_pend_formed[lrx_pend_wr[PEND_SLOT_W-1:0]] <= lrx_formed_s2;
        lrx_pend_cut[lrx_pend_wr[PEND_SLOT_W-1:0]] <= lrx_cut_s2;
        lrx_pend_clean[lrx_pend_wr[PEND_SLOT_W-1:0]] <= lrx_new_clean_s2;
        lrx_pend_wait[lrx_pend_wr[PEND_SLOT_W-1:0]] <= lrx_new_wait_s2;
        lrx_pend_crc_ok[lrx_pend_wr[PEND_SLOT_W-1:0]] <= lrx_crc_ok_s2;
        lrx_pend_crc_null[lrx_pend_wr[PEND_SLOT_W-1:0]] <= lrx_crc_null_s2;
        lrx_pend_early[lrx_pend_wr[PEND_SLOT_W-1:0]] <= 1'b0;
      end
      if (lrx_early_held_s2) lrx_pend_early[lrx_tail_slot] <= 1'b1;
      if (lrx_pop) lrx_pend_rd <= lrx_pend_rd + PEND_ONE;
    end
  end

  always @(posedge clk) begin
    for (pend_slot = 0; pend_slot < PEND_SLOTS; pend_slot = pend_slot + 1) begin
      if (lrx_push_s2 && (lrx_pend_wr[PEND_SLOT_W-1:0] == pend_slot[PEND_SLOT_W-1:0])) begin
        lrx_pend_hdr[pend_slot]  <= lrx_hdr_s2;
        lrx_pend_diff[pend_slot] <= lrx_crc_diff_s2;
      end
    end
  end

  // flit to decide: the queue head, or a clean flit arriving with the queue empty
  reg                 lrx_close_dec;
  reg                 lrx_formed_dec;
  reg                 lrx_cut_dec;
  reg                 lrx_rs_ok_dec;
  reg                 lrx_crc_ok_dec;
  reg                 lrx_crc_null_dec;
  reg                 lrx_fixed_dec;
  reg [MRT_HDR_W-1:0] lrx_hdr_dec;

  always @* begin
    if (lrx_head_valid) begin
      lrx_close_dec  = lrx_head_ready;
      lrx_formed_dec = lrx_pend_formed[lrx_head_slot];
      lrx_cut_dec    = lrx_pend_cut[lrx_head_slot];
      lrx_fixed_dec  = lrx_head_wait;
      if (lrx_head_wait) begin
        lrx_rs_ok_dec  = lrx_fix_rs_ok_s11;
        lrx_crc_ok_dec = lrx_fix_crc_ok_s11;
        lrx_crc_null_dec = lrx_fix_crc_null_s11;
        lrx_hdr_dec    = lrx_fix_hdr_s11;
      end else begin
        lrx_rs_ok_dec  = lrx_pend_clean[lrx_head_slot];
        lrx_crc_ok_dec = lrx_pend_crc_ok[lrx_head_slot];
        lrx_crc_null_dec = lrx_pend_crc_null[lrx_head_slot];
        lrx_hdr_dec    = lrx_pend_hdr[lrx_head_slot];
      end
    end else begin
      lrx_close_dec  = lrx_close_s2 & ~lrx_new_wait_s2;
      lrx_formed_dec = lrx_formed_s2;
      lrx_cut_dec    = lrx_cut_s2;
      lrx_fixed_dec  = 1'b0;
      lrx_rs_ok_dec  = lrx_new_clean_s2;
      lrx_crc_ok_dec = lrx_crc_ok_s2;
      lrx_crc_null_dec = lrx_crc_null_s2;
      lrx_hdr_dec    = lrx_hdr_s2;
    end
  end

  // header fields
  wire [   MRT_HDR_TYPE_W-1:0] lrx_type_dec;
  wire [      MRT_STACK_W-1:0] lrx_stack_dec;
  wire [            SEQ_W-1:0] lrx_seq_dec;
  wire [            SEQ_W-1:0] lrx_ack_field_dec;
  wire                         lrx_nak_field_dec;
  wire [      MRT_STACK_W-1:0] lrx_cr_stack_dec;
  wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count_dec;

  assign lrx_type_dec      = lrx_hdr_dec[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W];
  assign lrx_stack_dec     = lrx_hdr_dec[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
  assign lrx_seq_dec       = lrx_hdr_dec[MRT_HDR_SEQ_LSB+:SEQ_W];
  assign lrx_ack_field_dec = lrx_hdr_dec[MRT_HDR_ACK_LSB+:SEQ_W];
  assign lrx_nak_field_dec = lrx_hdr_dec[MRT_HDR_NAK_BIT];
  assign lrx_cr_stack_dec  = lrx_hdr_dec[MRT_HDR_CRSTACK_LSB+:MRT_HDR_CRSTACK_W];
  assign lrx_cr_count_dec  = lrx_hdr_dec[MRT_HDR_CRCOUNT_LSB+:MRT_HDR_CRCOUNT_W];

  // per-stack state, padded to four stacks
  reg  [                           SEQ_W-1:0] lrx_expected;
  wire [MRT_MAX_STACKS*MRT_HDR_CRCOUNT_W-1:0] lrx_cr_held;
  wire [                  MRT_MAX_STACKS-1:0] lrx_credit_ok_all;

  genvar stack;
  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_stack
      if (stack < NUM_STACKS) begin : g_used
        assign lrx_credit_ok_all[stack] = sfb_credit_ok[stack];
      end else begin : g_unused
        assign lrx_credit_ok_all[stack] = 1'b0;
      end
    end
  endgenerate

  // decision
  wire                         lrx_decide_dec;
  wire                         lrx_good_dec;
  wire                         lrx_known_dec;
  wire                         lrx_nop_dec;
  wire                         lrx_payload_dec;
  wire                         lrx_stack_ok_dec;
  wire [            SEQ_W-1:0] lrx_dist_dec;
  wire                         lrx_dist_zero_dec;
  wire                         lrx_dist_ahead_dec;
  wire                         lrx_dist_behind_dec;
  wire                         lrx_use_fields_dec;
  wire                         lrx_null_dec;
  wire                         lrx_fields_dec;
  wire                         lrx_new_dec;
  wire                         lrx_keep_dec;
  wire                         lrx_malformed_dec;
  wire                         lrx_uncorrectable_dec;
  wire                         lrx_crc_fail_dec;
  wire                         lrx_type_bad_dec;
  wire                         lrx_stack_bad_dec;
  wire                         lrx_gap_dec;
  wire                         lrx_duplicate_dec;
  wire                         lrx_nop_behind_dec;
  wire                         lrx_no_credit_dec;
  wire                         lrx_nak_event_dec;
  wire                         lrx_nak_clear_dec;
  wire                         lrx_nak_state_dec;
  wire                         lrx_early_nak_dec;
  wire                         lrx_cr_stack_ok_dec;
  wire [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_step_dec;
  wire                         lrx_cr_news_dec;
  wire                         lrx_cr_bad_dec;

  assign lrx_decide_dec = lrx_close_dec & lrx_enable & ~lrx_cut_dec;
  assign lrx_good_dec = lrx_formed_dec & lrx_rs_ok_dec & lrx_crc_ok_dec;
  assign lrx_nop_dec = (lrx_type_dec == MRT_TYPE_NOP);
  assign lrx_payload_dec = (lrx_type_dec == MRT_TYPE_PAYLOAD);
  assign lrx_known_dec = lrx_nop_dec | lrx_payload_dec;
  assign lrx_stack_ok_dec = STACK_LEGAL[lrx_stack_dec];

  assign lrx_dist_dec = lrx_seq_dec - lrx_expected;
  assign lrx_dist_zero_dec = (lrx_dist_dec == {SEQ_W{1'b0}});
  assign lrx_dist_behind_dec = lrx_dist_dec[SEQ_W-1];
  assign lrx_dist_ahead_dec = ~lrx_dist_zero_dec & ~lrx_dist_behind_dec;

  // A payload flit with a legal stack is judged by its sequence number. A
  // NOP needs no stack, and its stack field is not looked at.
  assign lrx_use_fields_dec = lrx_decide_dec & lrx_good_dec & lrx_known_dec;

  // A nullified flit lends only its ACK, NAK and credit fields, and only
  // when its type is known. lrx_use_fields_dec stays off for it, so it never
  // reaches the sequence checks, the commit or the NAK state.
  assign lrx_null_dec = lrx_decide_dec & lrx_formed_dec & lrx_rs_ok_dec & ~lrx_crc_ok_dec &
      lrx_crc_null_dec;
  assign lrx_fields_dec = lrx_use_fields_dec | (lrx_null_dec & lrx_known_dec);

  assign lrx_new_dec = lrx_use_fields_dec & lrx_payload_dec & lrx_stack_ok_dec & lrx_dist_zero_dec;
  assign lrx_keep_dec = lrx_new_dec & lrx_credit_ok_all[lrx_stack_dec];

  assign lrx_malformed_dec = lrx_decide_dec & ~lrx_formed_dec;
  assign lrx_uncorrectable_dec = lrx_decide_dec & lrx_formed_dec & ~lrx_rs_ok_dec;
  assign lrx_crc_fail_dec = lrx_decide_dec & lrx_formed_dec & lrx_rs_ok_dec & ~lrx_crc_ok_dec &
      ~lrx_crc_null_dec;
  assign lrx_type_bad_dec = lrx_decide_dec & lrx_good_dec & ~lrx_known_dec;
  assign lrx_stack_bad_dec = lrx_use_fields_dec & lrx_payload_dec & ~lrx_stack_ok_dec;
  assign lrx_gap_dec = lrx_use_fields_dec & (lrx_nop_dec | lrx_stack_ok_dec) & lrx_dist_ahead_dec;
  assign lrx_duplicate_dec = lrx_use_fields_dec & lrx_payload_dec & lrx_stack_ok_dec & lrx_dist_behind_dec;
  assign lrx_nop_behind_dec = lrx_use_fields_dec & lrx_nop_dec & lrx_dist_behind_dec;
  assign lrx_no_credit_dec = lrx_new_dec & ~lrx_credit_ok_all[lrx_stack_dec];

  assign lrx_nak_event_dec = lrx_malformed_dec | lrx_uncorrectable_dec | lrx_crc_fail_dec |
      lrx_type_bad_dec | lrx_stack_bad_dec | lrx_gap_dec | lrx_no_credit_dec;
  assign lrx_nak_clear_dec = lrx_keep_dec | (lrx_use_fields_dec & lrx_nop_dec & lrx_dist_zero_dec);

  // A flit decided in the cycle of an early NAK closed before the early
  // closing beat, so its effect on the NAK state comes first.
  assign lrx_early_nak_dec = lrx_early_nak & lrx_enable;
  assign lrx_nak_state_dec = ~lrx_nak_clear_dec & (lrx_nak_event_dec | lrx_nak_state);

  // credit field, taken only when 1 to 127 ahead of the count held
  assign lrx_cr_stack_ok_dec = STACK_LEGAL[lrx_cr_stack_dec];
  assign lrx_cr_step_dec = lrx_cr_count_dec - lrx_cr_held[MRT_HDR_CRCOUNT_W*lrx_cr_stack_dec+:MRT_HDR_CRCOUNT_W];
  assign lrx_cr_news_dec = lrx_fields_dec & lrx_cr_stack_ok_dec &
      (lrx_cr_step_dec != {MRT_HDR_CRCOUNT_W{1'b0}}) & ~lrx_cr_step_dec[MRT_HDR_CRCOUNT_W-1];
  assign lrx_cr_bad_dec = lrx_fields_dec & (~lrx_cr_stack_ok_dec | lrx_cr_step_dec[MRT_HDR_CRCOUNT_W-1]);

  // decision outputs
  // A corrected flit is patched in its landing slot at its own decision,
  // whether it is kept or not.
  assign lrx_commit_valid = lrx_close_dec;
  assign lrx_commit_keep = lrx_keep_dec;
  assign lrx_commit_stack = lrx_stack_dec;
  assign lrx_commit_fix = lrx_close_dec & lrx_fixed_dec & lrx_rs_ok_dec;
  assign lrx_commit_fix_bytes = lrx_fix_bytes_s11;
  assign lrx_commit_fix_values = lrx_fix_values_s11;
  assign lrx_commit_fix_hdr = lrx_fix_hdr_s11;

  // Symbols count as corrected once the CRC agrees, and a nullified flit
  // whose corrected CRC field is the exact complement agrees as well.
  assign lrx_fix_accept = lrx_decide_dec & lrx_fixed_dec & (lrx_good_dec | lrx_null_dec);

  assign lrx_rxack_valid = lrx_fields_dec;
  assign lrx_rxack_seq = lrx_ack_field_dec;
  assign lrx_rxack_nak = lrx_nak_field_dec;

  assign lrx_cr_valid = lrx_cr_news_dec;
  assign lrx_cr_stack = lrx_cr_stack_dec;
  assign lrx_cr_count = lrx_cr_count_dec;

  // expected sequence number and ACK
  // The ACK moves one flit per sfb_commit_done and never past E-1, so a
  // stray done after lrx_clear cannot acknowledge a flit not yet received.
  wire lrx_ack_step;

  assign lrx_ack_step = sfb_commit_done & ((lrx_ack_seq + 1'b1 != lrx_expected) | lrx_keep_dec);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_expected <= {SEQ_W{1'b0}};
      lrx_ack_seq  <= ACK_AFTER_CLEAR;
    end else if (lrx_clear) begin
      lrx_expected <= {SEQ_W{1'b0}};
      lrx_ack_seq  <= ACK_AFTER_CLEAR;
    end else begin
      if (lrx_keep_dec) lrx_expected <= lrx_expected + 1'b1;
      if (lrx_ack_step) lrx_ack_seq <= lrx_ack_seq + 1'b1;
    end
  end

  // credit counts held
  generate
    for (stack = 0; stack < MRT_MAX_STACKS; stack = stack + 1) begin : g_cr
      if (stack < NUM_STACKS) begin : g_used
        reg [MRT_HDR_CRCOUNT_W-1:0] lrx_cr_count_held;
        wire lrx_cr_take;

        assign lrx_cr_take = lrx_cr_news_dec & (lrx_cr_stack_dec == stack);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            lrx_cr_count_held <= {MRT_HDR_CRCOUNT_W{1'b0}};
          end else if (lrx_clear) begin
            lrx_cr_count_held <= {MRT_HDR_CRCOUNT_W{1'b0}};
          end else if (lrx_cr_take) begin
            lrx_cr_count_held <= lrx_cr_count_dec;
          end
        end

        assign lrx_cr_held[MRT_HDR_CRCOUNT_W*stack+:MRT_HDR_CRCOUNT_W] = lrx_cr_count_held;
      end else begin : g_unused
        assign lrx_cr_held[MRT_HDR_CRCOUNT_W*stack+:MRT_HDR_CRCOUNT_W] = {MRT_HDR_CRCOUNT_W{1'b0}};
      end
    end
  endgenerate

  // NAK
  // The request stays up until a header with nak = 1 has gone out, even if
  // the NAK state clears first, because txs may already have built it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_nak_state <= 1'b0;
      lrx_nak_req   <= 1'b0;
    end else if (lrx_clear) begin
      lrx_nak_state <= 1'b0;
      lrx_nak_req   <= 1'b0;
    end else begin
      lrx_nak_state <= lrx_nak_state_dec | lrx_early_nak_dec;
      lrx_nak_req <= (lrx_nak_event_dec & ~lrx_nak_state) | (lrx_early_nak_dec & ~lrx_nak_state_dec) |
          (lrx_nak_req & ~txs_nak_sent);
    end
  end

  // events
  wire lrx_any_error_dec;

  assign lrx_any_error_dec = lrx_uncorrectable_dec | lrx_crc_fail_dec | lrx_gap_dec |
      lrx_no_credit_dec | lrx_type_bad_dec | lrx_stack_bad_dec | lrx_cr_bad_dec | lrx_nop_behind_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_good_flit         <= 1'b0;
      lrx_progress          <= 1'b0;
      lrx_commit_progress   <= 1'b0;
      lrx_nak_sent          <= 1'b0;
      lrx_err_crc           <= 1'b0;
      lrx_err_uncorrectable <= 1'b0;
      lrx_err_gap           <= 1'b0;
      lrx_err_no_credit     <= 1'b0;
      lrx_err_type          <= 1'b0;
      lrx_err_stack         <= 1'b0;
      lrx_err_credit        <= 1'b0;
      lrx_err_nop_seq       <= 1'b0;
      lrx_err_framing       <= 1'b0;
      lrx_duplicate         <= 1'b0;
      lrx_nullified         <= 1'b0;
      lrx_err_hdr           <= {MRT_HDR_W{1'b0}};
      lrx_corrected_count   <= {MRT_FIX_COUNT_W{1'b0}};
    end else begin
      lrx_good_flit         <= lrx_fields_dec;
      lrx_progress          <= lrx_keep_dec;
      lrx_commit_progress   <= lrx_keep_dec & ~rply_outstanding;
      lrx_nak_sent          <= txs_nak_sent;
      lrx_err_crc           <= lrx_crc_fail_dec;
      lrx_err_uncorrectable <= lrx_uncorrectable_dec;
      lrx_err_gap           <= lrx_gap_dec;
      lrx_err_no_credit     <= lrx_no_credit_dec;
      lrx_err_type          <= lrx_type_bad_dec;
      lrx_err_stack         <= lrx_stack_bad_dec;
      lrx_err_credit        <= lrx_cr_bad_dec;
      lrx_err_nop_seq       <= lrx_nop_behind_dec;
      lrx_err_framing       <= lrx_early_s2 & lrx_enable;
      lrx_duplicate         <= lrx_duplicate_dec;
      lrx_nullified         <= lrx_null_dec;
      lrx_corrected_count   <= lrx_fix_accept ? lrx_fix_count_s11 : {MRT_FIX_COUNT_W{1'b0}};
      if (lrx_any_error_dec | lrx_duplicate_dec) lrx_err_hdr <= lrx_hdr_dec;
    end
  end

  // replay timer
  // The limit is registered, so a new REPLAY_TIMEOUT applies one cycle late.
  reg  [TIMER_W-1:0] lrx_timer_limit;
  reg  [TIMER_W-1:0] lrx_timer_count;
  wire               lrx_timer_run;
  wire               lrx_timer_expire;

  assign lrx_timer_run = lrx_enable & rply_outstanding & ~rply_progress & ~lrx_clear;
  assign lrx_timer_expire = lrx_timer_run & (lrx_timer_count >= lrx_timer_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_timer_limit <= {TIMER_W{1'b0}};
      lrx_timer_count <= {TIMER_W{1'b0}};
      lrx_timeout     <= 1'b0;
    end else begin
      lrx_timer_limit <= (cfg_replay_timeout == {TIMER_W{1'b0}}) ? {TIMER_W{1'b0}} :
          cfg_replay_timeout - 1'b1;
      lrx_timeout <= lrx_timer_expire;
      if (!lrx_timer_run || lrx_timer_expire) begin
        lrx_timer_count <= {TIMER_W{1'b0}};
      end else begin
        lrx_timer_count <= lrx_timer_count + 1'b1;
      end
    end
  end

  // landing flit that the far port may send next
  // A flit counts from the cycle after its beat 0 until the cycle of its
  // decision, so the hold drops in the cycle its committed flit shows in the
  // queue or, after a drop, at once. A beat stream that stalls inside a flit
  // gives up the hold after AGE_LIMIT cycles.
  reg [AGE_W-1:0] lrx_hold_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_hold_age <= {AGE_W{1'b0}};
    end else if (lrx_first) begin
      lrx_hold_age <= {AGE_W{1'b0}};
    end else if (lrx_hold_age != AGE_LIMIT) begin
      lrx_hold_age <= lrx_hold_age + 1'b1;
    end
  end

  function sendable;
    input [HOLD_HDR_W-1:0] hdr;
    input [SEQ_W-1:0] expected;
    input [MRT_MAX_STACKS-1:0] credit_ok;
    begin
      sendable = (hdr[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W] == MRT_TYPE_PAYLOAD) &
          STACK_LEGAL[hdr[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W]] &
          (hdr[MRT_HDR_SEQ_LSB+:SEQ_W] == expected) &
          credit_ok[hdr[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W]];
    end
  endfunction

  wire lrx_sendable_rx;
  wire lrx_sendable_s1;
  wire lrx_sendable_s2;
  wire lrx_hold_rx;
  wire lrx_hold_s1;
  wire lrx_hold_s2;
  wire lrx_hold_next;
  wire [PEND_PTR_W-1:0] lrx_pend_count;
  reg [PEND_SLOTS-1:0] lrx_hold_pend;
  reg lrx_hold_queued;
  reg lrx_hold_upper;
  reg [MRT_STACK_W-1:0] lrx_hold_upper_stack;
  reg [MRT_STACK_W-1:0] lrx_hold_lowest_stack;
  wire [MRT_STACK_W-1:0] lrx_hold_queued_stack;
  reg [MRT_STACK_W-1:0] lrx_hold_stack_next;
  integer hold_slot;

  assign lrx_sendable_rx = sendable(lrx_hdr_held[HOLD_HDR_W-1:0], lrx_expected, lrx_credit_ok_all);
  assign lrx_sendable_s1 = sendable(lrx_hdr_s1[HOLD_HDR_W-1:0], lrx_expected, lrx_credit_ok_all);
  assign lrx_sendable_s2 = sendable(lrx_hdr_s2[HOLD_HDR_W-1:0], lrx_expected, lrx_credit_ok_all);
  assign lrx_pend_count = lrx_pend_wr - lrx_pend_rd;

  // per stage, a flit that is not decided in this cycle
  assign lrx_hold_rx = lrx_sendable_rx & (lrx_frame_run != {IDX_W{1'b0}}) & (lrx_hold_age != AGE_LIMIT);
  assign lrx_hold_s1 = lrx_sendable_s1 & lrx_close_s1 & lrx_formed_s1 & ~lrx_cut_s1;
  assign lrx_hold_s2 = lrx_sendable_s2 & lrx_push_s2 & lrx_formed_s2 & ~lrx_cut_s2 &
      (lrx_new_wait_s2 | (lrx_new_clean_s2 & lrx_crc_ok_s2));

  // Every queue entry counts, not only the head, because a flit at E can sit
  // behind a NOP or a duplicate that waits for its correction. Two entries
  // can be at E by their headers as received, and the older one names the
  // stack. From the head slot up the slots are older than those below it, so
  // we take the lowest holding slot at or above the head and otherwise the
  // lowest holding slot, with both picks running side by side.
  always @* begin
    lrx_hold_queued = 1'b0;
    lrx_hold_upper = 1'b0;
    lrx_hold_upper_stack = {MRT_STACK_W{1'b0}};
    lrx_hold_lowest_stack = {MRT_STACK_W{1'b0}};
    for (hold_slot = 0; hold_slot < PEND_SLOTS; hold_slot = hold_slot + 1) begin
      lrx_hold_pend[hold_slot] =
          ({1'b0, hold_slot[PEND_SLOT_W-1:0] - lrx_head_slot} < lrx_pend_count) &
          ~(lrx_pop & (hold_slot[PEND_SLOT_W-1:0] == lrx_head_slot)) &
          lrx_pend_formed[hold_slot] & ~lrx_pend_cut[hold_slot] &
          (lrx_pend_wait[hold_slot] | (lrx_pend_clean[hold_slot] & lrx_pend_crc_ok[hold_slot])) &
          sendable(lrx_pend_hdr[hold_slot][HOLD_HDR_W-1:0], lrx_expected, lrx_credit_ok_all);
      if (lrx_hold_pend[hold_slot] && (hold_slot[PEND_SLOT_W-1:0] >= lrx_head_slot) &&
          !lrx_hold_upper) begin
        lrx_hold_upper = 1'b1;
        lrx_hold_upper_stack = lrx_pend_hdr[hold_slot][MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
      end
      if (lrx_hold_pend[hold_slot] && !lrx_hold_queued) begin
        lrx_hold_queued = 1'b1;
        lrx_hold_lowest_stack = lrx_pend_hdr[hold_slot][MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
      end
    end
  end

  assign lrx_hold_queued_stack = lrx_hold_upper ? lrx_hold_upper_stack : lrx_hold_lowest_stack;

  // A nullified flit at E leaves E as it was, so the flit behind it is at E
  // as well and its hold would follow on without a break. The hold drops in
  // the cycle of the nullified decision, so that mrt_txs sees it end and may
  // send the NOP it owes after a hold without a flit. We test the header as
  // received, not the corrected one, because a flit corrected into E never
  // held the port and must not take the hold from the flit at E behind it.
  wire [HOLD_HDR_W-1:0] lrx_hdr_rx_dec;
  wire lrx_null_at_e;

  assign lrx_hdr_rx_dec = lrx_head_valid ? lrx_pend_hdr[lrx_head_slot][HOLD_HDR_W-1:0] :
      lrx_hdr_s2[HOLD_HDR_W-1:0];
  assign lrx_null_at_e = lrx_null_dec & sendable(lrx_hdr_rx_dec, lrx_expected, lrx_credit_ok_all);
  assign lrx_hold_next = lrx_enable & ~lrx_clear & ~lrx_null_at_e &
      (lrx_hold_rx | lrx_hold_s1 | lrx_hold_s2 | lrx_hold_queued);

  // older stages first
  always @* begin
    if (lrx_hold_queued) begin
      lrx_hold_stack_next = lrx_hold_queued_stack;
    end else if (lrx_hold_s2) begin
      lrx_hold_stack_next = lrx_hdr_s2[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
    end else if (lrx_hold_s1) begin
      lrx_hold_stack_next = lrx_hdr_s1[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
    end else begin
      lrx_hold_stack_next = lrx_hdr_held[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_hold_valid <= 1'b0;
      lrx_hold_stack <= {MRT_STACK_W{1'b0}};
    end else begin
      lrx_hold_valid <= lrx_hold_next;
      lrx_hold_stack <= lrx_hold_stack_next;
    end
  end

endmodule
