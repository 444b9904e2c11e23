// Formal harness for mrt_lrx: commit order and the ACK against commit_done.
module mrt_lrx_fv #(
    parameter NUM_STACKS = 4,
    parameter SEQ_W      = 8,
    parameter COPY_MAX   = 0
) (
    input wire                  clk,
    input wire [          31:0] fv_hdr,
    input wire [          31:0] fv_crc,
    input wire                  fv_clean,
    input wire [NUM_STACKS-1:0] fv_credit_ok,
    input wire                  fv_done,
    input wire                  fv_nak_sent,
    input wire                  fv_enable,
    input wire                  fv_clear,
    input wire                  fv_outstanding,
    input wire                  fv_progress,
    input wire [          15:0] fv_timeout
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = MRT_TAG_SKIP;
  localparam PENDING_W = 3;
  localparam [PENDING_W-1:0] PENDING_MAX = 3'd4;
  localparam SW = SEQ_W;
  localparam [SW-1:0] SEQ_HALF = 1 << (SW - 1);
  localparam [SW-1:0] SEQ_TWO = 2;

  // reset for the first two cycles
  reg  [1:0] fv_reset_count = 2'd0;
  wire       rst_n;

  always @(posedge clk) begin
    if (fv_reset_count != 2'd2) fv_reset_count <= fv_reset_count + 1'b1;
  end

  assign rst_n = (fv_reset_count == 2'd2);

  // Back-to-back flits with zero data except the free header and CRC field,
  // so the CRC check becomes a free comparison.
  reg  [     IDX_W-1:0] fv_idx;
  wire [MRT_BEAT_W-1:0] fv_data;
  wire                  fv_close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_idx <= {IDX_W{1'b0}};
    else fv_idx <= fv_idx + 1'b1;
  end

  assign fv_close = rst_n && (fv_idx == 2'd3);
  assign fv_data = (fv_idx == 2'd0) ? {{(MRT_BEAT_W - 32) {1'b0}}, fv_hdr} :
      (fv_idx == 2'd3) ? {{(MRT_BEAT_W - MRT_CRC_BEAT3_LSB - 32) {1'b0}}, fv_crc,
                          {MRT_CRC_BEAT3_LSB{1'b0}}} : {MRT_BEAT_W{1'b0}};

  // sequence number of each flit, carried to its decision, and the verdict
  reg [MRT_HDR_W-1:0] fv_hdr_held;
  reg [MRT_HDR_W-1:0] fv_hdr_s1;
  reg [MRT_HDR_W-1:0] fv_hdr_s2;
  reg                 fv_close_s1;
  reg                 fv_close_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_hdr_held <= {MRT_HDR_W{1'b0}};
      fv_hdr_s1   <= {MRT_HDR_W{1'b0}};
      fv_hdr_s2   <= {MRT_HDR_W{1'b0}};
      fv_close_s1 <= 1'b0;
      fv_close_s2 <= 1'b0;
    end else begin
      if (fv_idx == 2'd0) fv_hdr_held <= fv_hdr;
      if (fv_close) fv_hdr_s1 <= fv_hdr_held;
      fv_hdr_s2   <= fv_hdr_s1;
      fv_close_s1 <= fv_close;
      fv_close_s2 <= fv_close_s1;
    end
  end

  // The sfb stub writes commits in order and holds at most PENDING_MAX unwritten.
  // With COPY_MAX set it also writes every commit at most COPY_MAX cycles
  // after its decision, the copy time of a flit that finds no copy waiting.
  wire                  lrx_commit_valid;
  wire                  lrx_commit_keep;
  wire [           1:0] lrx_commit_stack;
  wire [        SW-1:0] lrx_ack_seq;
  wire                  lrx_nak_req;
  wire                  lrx_nak_state;
  wire                  sfb_commit_done;
  wire                  txs_nak_sent;
  wire [NUM_STACKS-1:0] sfb_credit_ok;
  reg  [ PENDING_W-1:0] fv_pending;

  assign sfb_credit_ok = (fv_pending == PENDING_MAX) ? {NUM_STACKS{1'b0}} : fv_credit_ok;
  wire                  fv_copy_late;

  assign sfb_commit_done = (fv_done || fv_pending == PENDING_MAX || fv_copy_late) && (fv_pending != 0);
  assign txs_nak_sent = fv_nak_sent && lrx_nak_req;

  /* verilator lint_off PINCONNECTEMPTY */  // only the commit and ACK side is checked
  mrt_lrx #(
      .NUM_STACKS(NUM_STACKS),
      .SEQ_W     (SEQ_W)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lrx_enable           (fv_enable),
      .lrx_clear            (fv_clear),
      .rxeb_rd_valid        (rst_n),
      .rxeb_rd_tag          ({1'b0, fv_idx}),
      .rxeb_rd_data         (fv_data),
      .fdec_verdict_valid   (fv_close_s2),
      .fdec_clean           (fv_clean),
      .fdec_fixable         (1'b0),
      .fdec_fix_valid       (1'b0),
      .fdec_fix_bytes       (32'd0),
      .fdec_fix_values      (32'd0),
      .fdec_fix_count       (3'd0),
      .lrx_commit_valid     (lrx_commit_valid),
      .lrx_commit_keep      (lrx_commit_keep),
      .lrx_commit_stack     (lrx_commit_stack),
      .lrx_commit_fix       (),
      .lrx_commit_fix_bytes (),
      .lrx_commit_fix_values(),
      .sfb_credit_ok        (sfb_credit_ok),
      .sfb_commit_done      (sfb_commit_done),
      .lrx_ack_seq          (lrx_ack_seq),
      .lrx_nak_req          (lrx_nak_req),
      .lrx_nak_state        (lrx_nak_state),
      .txs_nak_sent         (txs_nak_sent),
      .lrx_cr_valid         (),
      .lrx_cr_stack         (),
      .lrx_cr_count         (),
      .lrx_rxack_valid      (),
      .lrx_rxack_seq        (),
      .lrx_rxack_nak        (),
      .cfg_replay_timeout   (fv_timeout),
      .rply_outstanding     (fv_outstanding),
      .rply_progress        (fv_progress),
      .lrx_timeout          (),
      .lrx_good_flit        (),
      .lrx_progress         (),
      .lrx_commit_progress  (),
      .lrx_nak_sent         (),
      .lrx_err_crc          (),
      .lrx_err_uncorrectable(),
      .lrx_err_gap          (),
      .lrx_err_no_credit    (),
      .lrx_err_type         (),
      .lrx_err_stack        (),
      .lrx_err_credit       (),
      .lrx_err_nop_seq      (),
      .lrx_duplicate        (),
      .lrx_err_hdr          (),
      .lrx_corrected_count  (),
      .lrx_fix_lane_valid   (),
      .lrx_fix_lane         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // reference: E, commits unwritten and the last flit written
  reg [SW-1:0] fv_expected;
  reg [SW-1:0] fv_written;
  reg                 fv_nak_req_q;
  reg                 fv_nak_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_expected <= {SW{1'b0}};
      fv_written  <= {SW{1'b1}};
      fv_pending  <= {PENDING_W{1'b0}};
    end else if (fv_clear) begin
      fv_expected <= {SW{1'b0}};
      fv_written  <= {SW{1'b1}};
      fv_pending  <= {PENDING_W{1'b0}};
    end else begin
      if (lrx_commit_keep) fv_expected <= fv_expected + 1'b1;
      if (sfb_commit_done) fv_written <= fv_written + 1'b1;
      fv_pending <= fv_pending + lrx_commit_keep - sfb_commit_done;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_nak_req_q   <= 1'b0;
      fv_nak_state_q <= 1'b0;
    end else begin
      fv_nak_req_q   <= lrx_nak_req;
      fv_nak_state_q <= lrx_nak_state;
    end
  end

  // Cycles since the decision of each kept flit, by the low bits of its
  // sequence number, 1 in the cycle after the decision. The oldest unwritten
  // flit is written+1 and the oldest the ACK does not name is ack+1.
  localparam AGE_W = 4;
  localparam SLOT_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] COPY_LIMIT = COPY_MAX;

  reg  [ AGE_W-1:0] fv_keep_age[0:(1<<SLOT_W)-1];
  wire [    SW-1:0] fv_unwritten_seq = fv_written + 1'b1;
  wire [    SW-1:0] fv_unacked_seq = lrx_ack_seq + 1'b1;
  wire [    SW-1:0] fv_unacked = fv_expected - fv_unacked_seq;
  wire [AGE_W-1:0] fv_unwritten_age = fv_keep_age[fv_unwritten_seq[SLOT_W-1:0]];
  wire [AGE_W-1:0] fv_unacked_age = fv_keep_age[fv_unacked_seq[SLOT_W-1:0]];

  assign fv_copy_late = (COPY_MAX != 0) && fv_unwritten_age >= COPY_LIMIT;

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < (1 << SLOT_W); slot = slot + 1) begin
      if (lrx_commit_keep && fv_expected[SLOT_W-1:0] == slot[SLOT_W-1:0]) begin
        fv_keep_age[slot] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else if (fv_keep_age[slot] != AGE_MAX) begin
        fv_keep_age[slot] <= fv_keep_age[slot] + 1'b1;
      end
    end
  end

  // the decided flit, from the harness copy of its header
  wire [SW-1:0] fv_seq_s2 = fv_hdr_s2[MRT_HDR_SEQ_LSB+:SW];
  wire [1:0] fv_stack_s2 = fv_hdr_s2[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
  wire fv_payload_s2 = fv_hdr_s2[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W] == MRT_TYPE_PAYLOAD;
  wire fv_stack_ok_s2 = 32'(fv_stack_s2) < NUM_STACKS;
  wire [SW-1:0] fv_dist_s2 = fv_seq_s2 - fv_expected;
  wire fv_ahead_s2 = fv_dist_s2 != {SW{1'b0}} && fv_dist_s2 < SEQ_HALF;

  // Framing, RS and CRC results are taken from the unit, so the harness only
  // judges good payload flits with a legal stack by their sequence number.
  wire fv_judged_s2 = u_dut.lrx_decide_dec && u_dut.lrx_good_dec && fv_payload_s2 && fv_stack_ok_s2;

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      // one decision per closing beat, two cycles on, since no flit here
      // waits for a correction and the pending queue stays empty
      assert (lrx_commit_valid == fv_close_s2);
      assert (u_dut.lrx_pend_wr == u_dut.lrx_pend_rd);

      // commits in order: the committed flit is E, and E is the reference
      assert (!lrx_commit_keep || fv_seq_s2 == fv_expected);
      assert (u_dut.lrx_expected == fv_expected);

      // nothing lost: the flit E with a credit is kept
      if (fv_judged_s2 && fv_dist_s2 == {SW{1'b0}} && fv_credit_ok[fv_stack_s2] &&
          fv_pending != PENDING_MAX) begin
        assert (lrx_commit_keep);
      end

      // a flit ahead of E is a gap with a NAK, one behind is a duplicate without
      if (fv_judged_s2 && fv_ahead_s2) begin
        assert (u_dut.lrx_gap_dec && u_dut.lrx_nak_event_dec && !u_dut.lrx_duplicate_dec);
      end
      if (fv_judged_s2 && fv_dist_s2 >= SEQ_HALF) begin
        assert (u_dut.lrx_duplicate_dec && !u_dut.lrx_nak_event_dec && !lrx_commit_keep);
      end

      // keep only with a credit
      assert (!lrx_commit_keep || sfb_credit_ok[lrx_commit_stack]);

      // the ACK never passes the last flit written
      assert (SW'(fv_written - lrx_ack_seq) < SEQ_HALF);

      // a write of cycle t shows in the ACK in cycle t+1
      assert (lrx_ack_seq == fv_written);

      // the ACK covers every flit committed except those still unwritten
      assert (fv_pending <= PENDING_MAX);
      assert (SW'(fv_expected - lrx_ack_seq - 1'b1) == SW'(fv_pending));

      // ACK bound: a kept flit is named by the ACK at most COPY_MAX + 1
      // cycles after its decision, one cycle after its write
      if (COPY_MAX != 0 && fv_unacked != {SW{1'b0}}) begin
        assert (fv_unacked_age <= COPY_LIMIT);
      end

      // no second NAK while in NAK state
      assert (!(lrx_nak_req && !fv_nak_req_q && fv_nak_state_q));

      // reachable: commits with writes pending, a NAK after two writes, and
      // a commit, a duplicate and a gap across the wrap of E
      cover (lrx_commit_keep && fv_expected == SEQ_TWO && fv_pending == 3'd2);
      cover (fv_written == SEQ_TWO && !fv_nak_state_q && lrx_nak_req);
      cover (lrx_commit_keep && fv_expected == {SW{1'b1}});
      cover (fv_judged_s2 && fv_dist_s2 >= SEQ_HALF && fv_seq_s2 > fv_expected);
      cover (fv_judged_s2 && fv_ahead_s2 && fv_seq_s2 < fv_expected);
    end
  end

endmodule
