// Commit order, credit use, ACK, NAK and hold rules of mrt_lrx, nullified flits included.
module mrt_lrx_chk #(
    parameter int NUM_STACKS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lrx_enable,
    input logic                  lrx_clear,
    input logic                  rxeb_rd_valid,
    input logic [           2:0] rxeb_rd_tag,
    input logic                  fdec_verdict_valid,
    input logic                  lrx_commit_valid,
    input logic                  lrx_commit_keep,
    input logic [           1:0] lrx_commit_stack,
    input logic [NUM_STACKS-1:0] sfb_credit_ok,
    input logic                  sfb_commit_done,
    input logic [           7:0] lrx_ack_seq,
    input logic                  lrx_nak_req,
    input logic                  lrx_nak_state,
    input logic                  txs_nak_sent,
    input logic [           7:0] lrx_expected,
    input logic [           7:0] lrx_seq_dec,
    input logic                  lrx_decide_dec,
    input logic                  lrx_good_dec,
    input logic                  lrx_nak_event_dec,
    input logic                  lrx_nak_clear_dec,
    input logic                  lrx_nak_state_dec,
    input logic                  lrx_null_dec,
    input logic [          31:0] lrx_hdr_dec,
    input logic                  fdec_fixable,
    input logic                  fdec_fix_valid,
    input logic                  lrx_head_valid,
    input logic                  lrx_head_wait,
    input logic [           3:0] lrx_pend_wr,
    input logic [           3:0] lrx_pend_rd,
    input logic                  lrx_push_s2,
    input logic                  lrx_fix_accept,
    input logic [           2:0] lrx_lane_left,
    input logic [          31:0] rxeb_rd_hdr,
    input logic                  lrx_hold_valid,
    input logic [           1:0] lrx_hold_stack
);

  localparam int TAG_SKIP = 2;
  localparam logic [1:0] IDX_CLOSE = 2'd3;
  localparam logic [2:0] TAG_EARLY_CLOSE = 3'b111;
  localparam logic [1:0] SPACING_FULL = 2'd3;
  localparam int PENDING_W = 9;
  localparam int PEND_SLOTS = 8;
  localparam int CLEAN_DELAY = 2;
  localparam int FIX_DELAY = 11;
  localparam int AGE_W = 5;

  logic closing;
  assign closing = rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && (rxeb_rd_tag[1:0] == IDX_CLOSE);

  // Closing beats are at least four flit beats apart while the hop is active.
  // A beat that mrt_port marked as a too-early closing beat was a flit beat,
  // so it counts.
  logic [1:0] beats_since_close;
  logic       counted_beat;

  assign counted_beat = rxeb_rd_valid && (!rxeb_rd_tag[TAG_SKIP] || rxeb_rd_tag == TAG_EARLY_CLOSE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_since_close <= SPACING_FULL;
    else if (!lrx_enable) beats_since_close <= SPACING_FULL;
    else if (closing) beats_since_close <= '0;
    else if (counted_beat && beats_since_close != SPACING_FULL) beats_since_close <= beats_since_close + 2'd1;
  end

  a_close_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && lrx_enable |-> beats_since_close == SPACING_FULL)
  else $error("mrt_lrx: closing beat less than four flit beats after the last one");

  // commits kept and not yet written
  logic [PENDING_W-1:0] pending;
  logic                 done_counts;

  assign done_counts = sfb_commit_done && (pending != 0 || lrx_commit_keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (lrx_clear) pending <= '0;
    else pending <= pending + PENDING_W'(lrx_commit_keep) - PENDING_W'(done_counts);
  end

  // Copies still being written, across lrx_clear. A commit just before a
  // clear gets its sfb_commit_done after it, and the ACK ignores that done.
  logic [PENDING_W-1:0] copies;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copies <= '0;
    else copies <= copies + PENDING_W'(lrx_commit_keep) - PENDING_W'(sfb_commit_done);
  end

  // Closing beats waiting for their decision, with the age of the oldest.
  // Ages are kept as arrival cycles in a small ring, in arrival order.
  logic [3:0] close_count;
  logic [AGE_W-1:0] oldest_age;
  int unsigned clock_count;
  int unsigned close_cycle[$];

  // kept flits not yet named by the ACK, with their closing beat cycle
  typedef struct packed {
    logic [7:0]  seq;
    int unsigned close_at;
  } kept_t;

  kept_t kept[$];

  // Decision cycles of the copies not yet written, across lrx_clear, and
  // whether every write of the current copy backlog came at the sfb copy
  // rate: 5 cycles after its decision or 4 after the write before it.
  localparam int COPY_FIRST = 5;
  localparam int COPY_NEXT = 4;

  int unsigned copy_decided[$];
  int unsigned last_done;
  logic        copy_rate_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_decided.delete();
      last_done <= 0;
      copy_rate_kept <= 1'b1;
    end else begin
      if (sfb_commit_done && copy_decided.size() != 0) begin
        void'(copy_decided.pop_front());
      end else if (copy_decided.size() != 0) begin
        if (clock_count >= copy_decided[0] + COPY_FIRST && clock_count >= last_done + COPY_NEXT) begin
          copy_rate_kept <= 1'b0;
        end
      end else if (copies == 0) begin
        copy_rate_kept <= 1'b1;
      end
      if (sfb_commit_done) last_done <= clock_count;
      if (lrx_commit_keep) copy_decided.push_back(clock_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_count <= 0;
      close_cycle.delete();
      kept.delete();
    end else begin
      clock_count <= clock_count + 1;
      if (kept.size() != 0 && 8'(lrx_ack_seq - kept[0].seq) < 8'd128) kept.pop_front();
      if (lrx_clear) kept.delete();
      else if (lrx_commit_keep && close_cycle.size() != 0) kept.push_back('{lrx_expected, close_cycle[0]});
      if (lrx_commit_valid && close_cycle.size() != 0) close_cycle.pop_front();
      if (closing) close_cycle.push_back(clock_count);
    end
  end

  always_comb begin
    close_count = 4'(close_cycle.size());
    oldest_age  = (close_cycle.size() == 0) ? '0 : AGE_W'(clock_count - close_cycle[0]);
  end

  // one decision per closing beat, in arrival order, within the correction delay
  a_decision_has_close :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_commit_valid |-> close_count != 0)
  else $error("mrt_lrx: commit decision without a closing beat");

  a_clean_fast :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid |-> oldest_age >= AGE_W'(CLEAN_DELAY))
  else $error("mrt_lrx: decision earlier than the verdict");

  a_decision_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_age <= AGE_W'(FIX_DELAY))
  else $error("mrt_lrx: a flit waited longer than the correction delay");

  a_clean_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdec_verdict_valid && !fdec_fixable && !lrx_head_valid |-> lrx_commit_valid)
  else $error("mrt_lrx: clean flit with nothing ahead not decided at its verdict");

  // pending queue and correction results
  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_push_s2 |-> 4'(lrx_pend_wr - lrx_pend_rd) < 4'(PEND_SLOTS) || lrx_commit_valid)
  else $error("mrt_lrx: pending queue overflow");

  a_fix_meets_waiting_head :
  assert property (@(posedge clk) disable iff (!rst_n) fdec_fix_valid |-> lrx_head_valid && lrx_head_wait)
  else $error("mrt_lrx: correction result does not meet a waiting flit at the queue head");

  a_fix_lanes_free :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_fix_accept |-> lrx_lane_left == '0)
  else $error("mrt_lrx: corrected symbols of the previous flit still being counted");

  // keep only with a credit, and only the expected sequence number
  a_keep_is_decision :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_commit_keep |-> lrx_commit_valid);

  a_keep_stack_legal :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_commit_keep |-> 32'(lrx_commit_stack) < NUM_STACKS)
  else $error("mrt_lrx: commit of a stack beyond NUM_STACKS");

  a_keep_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_keep && 32'(lrx_commit_stack) < NUM_STACKS |-> sfb_credit_ok[lrx_commit_stack])
  else $error("mrt_lrx: commit without a credit");

  a_keep_is_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_commit_keep |-> lrx_seq_dec == lrx_expected)
  else $error("mrt_lrx: committed sequence number is not E");

  a_expected_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_keep && !lrx_clear |=> lrx_expected == $past(
      lrx_expected
  ) + 8'd1)
  else $error("mrt_lrx: E did not advance by one on a commit");

  a_expected_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lrx_commit_keep && !lrx_clear |=> lrx_expected == $past(
      lrx_expected
  ))
  else $error("mrt_lrx: E moved without a commit");

  // ACK follows sfb_commit_done, one flit per done, never past the last written
  a_ack_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      PENDING_W'(8'(lrx_expected - lrx_ack_seq - 8'd1)) == pending)
  else $error("mrt_lrx: ACK disagrees with the commits written");

  a_ack_moves_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done_counts && !lrx_clear |=> $stable(
      lrx_ack_seq
  ))
  else $error("mrt_lrx: ACK moved without sfb_commit_done");

  a_ack_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_counts && !lrx_clear |=> lrx_ack_seq == $past(
      lrx_ack_seq
  ) + 8'd1)
  else $error("mrt_lrx: sfb_commit_done not reflected in the ACK the next cycle");

  // ACK bound: a kept flit that finds no copy waiting is written 4 or 5 cycles
  // after its decision, so the ACK names it within ACK_LAG cycles
  localparam int ACK_LAG = 6;
  localparam int LAG_W = 4;

  logic             lag_track;
  logic [      7:0] lag_seq;
  logic [LAG_W-1:0] lag_age;
  logic             lag_covered;

  assign lag_covered = 8'(lrx_ack_seq - lag_seq) < 8'd128;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_track <= 1'b0;
      lag_seq   <= '0;
      lag_age   <= '0;
    end else if (lrx_clear) begin
      lag_track <= 1'b0;
    end else if (lrx_commit_keep && copies == 0) begin
      lag_track <= 1'b1;
      lag_seq   <= lrx_expected;
      lag_age   <= LAG_W'(1);
    end else if (lag_track && lag_covered) begin
      lag_track <= 1'b0;
    end else if (lag_track && lag_age != '1) begin
      lag_age <= lag_age + LAG_W'(1);
    end
  end

  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lag_track |-> lag_covered || lag_age < LAG_W'(ACK_LAG))
  else $error("mrt_lrx: kept flit %0d not acknowledged %0d cycles after its decision", lag_seq, ACK_LAG);

  // ACK bound for every kept flit, behind a correction or not. A decision
  // comes at most FIX_DELAY cycles after the closing beat, and the sfb copies
  // one kept flit per 4 cycles, the first 5 cycles after its decision, so with
  // closing beats at least four cycles apart the write is at most 16 cycles
  // after the closing beat and the ACK names the flit one cycle later.
  localparam int ACK_BOUND = FIX_DELAY + 6;

  logic  kept_any;
  kept_t kept_oldest;
  int unsigned kept_age;

  // the oldest kept flit the ACK does not name yet
  always_comb begin
    kept_any = 1'b0;
    kept_oldest = '0;
    foreach (kept[index]) begin
      if (!kept_any && 8'(lrx_ack_seq - kept[index].seq) >= 8'd128) begin
        kept_any = 1'b1;
        kept_oldest = kept[index];
      end
    end
    kept_age = kept_any ? clock_count - kept_oldest.close_at : 0;
  end

  // A write later than the copy rate (the tb_lrx sfb stub, or a run of
  // dropped flits between two kept ones) exempts the flits of that backlog.
  a_ack_bound_after_fix :
  assert property (@(posedge clk) disable iff (!rst_n || !copy_rate_kept) kept_any |-> kept_age < ACK_BOUND)
  else $error("mrt_lrx: kept flit %0d not acknowledged %0d cycles after its closing beat",
              kept_oldest.seq, ACK_BOUND);

  a_done_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_commit_done |-> copies != 0 || lrx_commit_keep)
  else $error("mrt_lrx: sfb_commit_done with no commit outstanding");

  // sequence classes of a good payload flit with a legal stack, as in the
  // mrt_lrx proof: E with a credit is kept, ahead of E is a gap with a NAK,
  // behind E is a duplicate without one
  localparam logic [1:0] TYPE_PAYLOAD = 2'd1;

  logic       judged;
  logic [1:0] judged_stack;
  logic [7:0] judged_dist;

  assign judged_stack = lrx_hdr_dec[3:2];
  assign judged = lrx_decide_dec && lrx_good_dec && lrx_hdr_dec[1:0] == TYPE_PAYLOAD &&
      32'(judged_stack) < NUM_STACKS;
  assign judged_dist = 8'(lrx_seq_dec - lrx_expected);

  a_expected_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      judged && judged_dist == 8'd0 && sfb_credit_ok[judged_stack] |-> lrx_commit_keep)
  else $error("mrt_lrx: expected flit %0d with a credit not kept", lrx_seq_dec);

  a_ahead_is_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      judged && judged_dist != 8'd0 && !judged_dist[7] |-> !lrx_commit_keep && lrx_nak_event_dec)
  else $error("mrt_lrx: flit %0d ahead of E not taken as a gap", lrx_seq_dec);

  a_behind_is_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n)
      judged && judged_dist[7] |-> !lrx_commit_keep && !lrx_nak_event_dec)
  else $error("mrt_lrx: flit %0d behind E not dropped as a duplicate", lrx_seq_dec);

  // NAK
  a_nak_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_nak_req && !txs_nak_sent && !lrx_clear |=> lrx_nak_req)
  else $error("mrt_lrx: NAK request dropped before it was sent");

  // A too-early closing beat may enter a new NAK state in the cycle in which
  // an older flit clears the old one.
  a_nak_once :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lrx_nak_req
  ) |-> $past(
      !lrx_nak_state || lrx_nak_clear_dec
  ) && lrx_nak_state)
  else $error("mrt_lrx: second NAK while in NAK state");

  // Nullified flits. Such a flit is dropped without a NAK, keeps E and the
  // NAK state, and lends only its ACK, NAK and credit fields, as a NOP
  // would, unless its type is reserved.
  logic       null_rxack_valid;
  logic [7:0] null_rxack_seq;
  logic       null_rxack_nak;
  logic       null_cr_valid;
  logic       null_errors;
  logic       null_known;

  assign null_rxack_valid = mrt_lrx.lrx_rxack_valid;
  assign null_rxack_seq = 8'(mrt_lrx.lrx_rxack_seq);
  assign null_rxack_nak = mrt_lrx.lrx_rxack_nak;
  assign null_cr_valid = mrt_lrx.lrx_cr_valid;
  assign null_errors = mrt_lrx.lrx_crc_fail_dec | mrt_lrx.lrx_uncorrectable_dec |
      mrt_lrx.lrx_malformed_dec | mrt_lrx.lrx_type_bad_dec | mrt_lrx.lrx_stack_bad_dec |
      mrt_lrx.lrx_gap_dec | mrt_lrx.lrx_no_credit_dec | mrt_lrx.lrx_nop_behind_dec |
      mrt_lrx.lrx_duplicate_dec;
  assign null_known = lrx_hdr_dec[1:0] == TYPE_PAYLOAD || lrx_hdr_dec[1:0] == 2'd0;

  a_null_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_null_dec |-> lrx_commit_valid && !lrx_commit_keep)
  else $error("mrt_lrx: nullified flit %0d kept", lrx_seq_dec);

  a_null_no_nak :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_null_dec |-> !lrx_nak_event_dec && !lrx_nak_clear_dec && lrx_nak_state_dec == lrx_nak_state)
  else $error("mrt_lrx: nullified flit changed the NAK state");

  a_null_expected_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_null_dec && !lrx_clear |=> $stable(
      lrx_expected
  ))
  else $error("mrt_lrx: nullified flit moved E");

  a_null_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_null_dec |-> !null_errors)
  else $error("mrt_lrx: nullified flit taken as an error or a duplicate");

  a_null_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_null_dec |-> null_rxack_valid == null_known &&
      (!null_known || (null_rxack_seq == lrx_hdr_dec[19:12] && null_rxack_nak == lrx_hdr_dec[20])) &&
      (null_known || !null_cr_valid))
  else $error("mrt_lrx: ACK, NAK or credit fields of a nullified flit not taken as from a NOP");

  // cover points

  // Pulses that are not on the port list above are read from the bound unit.
  logic       cov_crc;
  logic       cov_uncorrectable;
  logic       cov_gap;
  logic       cov_no_credit;
  logic       cov_type;
  logic       cov_stack;
  logic       cov_credit;
  logic       cov_nop_seq;
  logic       cov_framing;
  logic       cov_duplicate;
  logic       cov_rxack_valid;
  logic       cov_cr_valid;
  logic [31:0] cov_fix_bytes;
  logic [2:0] cov_fix_count;

  assign cov_crc = mrt_lrx.lrx_err_crc;
  assign cov_uncorrectable = mrt_lrx.lrx_err_uncorrectable;
  assign cov_gap = mrt_lrx.lrx_err_gap;
  assign cov_no_credit = mrt_lrx.lrx_err_no_credit;
  assign cov_type = mrt_lrx.lrx_err_type;
  assign cov_stack = mrt_lrx.lrx_err_stack;
  assign cov_credit = mrt_lrx.lrx_err_credit;
  assign cov_nop_seq = mrt_lrx.lrx_err_nop_seq;
  assign cov_framing = mrt_lrx.lrx_err_framing;
  assign cov_duplicate = mrt_lrx.lrx_duplicate;
  assign cov_rxack_valid = mrt_lrx.lrx_rxack_valid;
  assign cov_cr_valid = mrt_lrx.lrx_cr_valid;
  assign cov_fix_bytes = mrt_lrx.fdec_fix_bytes;
  assign cov_fix_count = mrt_lrx.fdec_fix_count;

  cp_err_crc :
  cover property (@(posedge clk) disable iff (!rst_n) cov_crc);

  cp_err_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) cov_uncorrectable);

  cp_err_gap :
  cover property (@(posedge clk) disable iff (!rst_n) cov_gap);

  cp_err_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) cov_no_credit);

  cp_err_type :
  cover property (@(posedge clk) disable iff (!rst_n) cov_type);

  cp_err_stack :
  cover property (@(posedge clk) disable iff (!rst_n) cov_stack);

  cp_err_credit_window :
  cover property (@(posedge clk) disable iff (!rst_n) cov_credit);

  cp_err_nop_behind :
  cover property (@(posedge clk) disable iff (!rst_n) cov_nop_seq);

  cp_err_early_close :
  cover property (@(posedge clk) disable iff (!rst_n) cov_framing);

  cp_err_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) cov_duplicate);

  cp_nullified :
  cover property (@(posedge clk) disable iff (!rst_n) lrx_null_dec && null_known);

  cp_nullified_nak :
  cover property (@(posedge clk) disable iff (!rst_n) lrx_null_dec && null_rxack_valid && null_rxack_nak);

  cp_nullified_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) lrx_null_dec && !null_known);

  cp_nullified_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) lrx_null_dec && lrx_head_valid && lrx_head_wait);

  // Corrected header bytes of the flit at the queue head, noted when the
  // correction result meets it and used at its decision. The ACK field is in
  // header bytes 1 and 2, the credit field in bytes 2 and 3.
  logic [3:0] fix_hdr_now;
  logic [3:0] fix_hdr_q;
  logic [3:0] fix_hdr;

  always_comb begin
    fix_hdr_now = '0;
    if (fdec_fix_valid) begin
      for (int slot = 0; slot < 4; slot++) begin
        if (slot < int'(cov_fix_count) && cov_fix_bytes[slot*8+:8] < 8'd4)
          fix_hdr_now[cov_fix_bytes[slot*8+:2]] = 1'b1;
      end
    end
    fix_hdr = fdec_fix_valid ? fix_hdr_now : fix_hdr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fix_hdr_q <= '0;
    else if (lrx_commit_valid || lrx_clear) fix_hdr_q <= '0;
    else if (fdec_fix_valid) fix_hdr_q <= fix_hdr_now;
  end

  cp_fix_hdr_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid && cov_rxack_valid && (fix_hdr[1] || fix_hdr[2]));

  cp_fix_hdr_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid && cov_cr_valid && (fix_hdr[2] || fix_hdr[3]));

  // Hold for the far port. We follow every flit from its beat 0 to its
  // decision and judge it by its header as received, against E and the
  // credits of the cycle. The hold is registered, so the hold of cycle t + 1
  // answers for the flits of cycle t, and we keep their list for one cycle.
  // A flit still arriving counts for 12 cycles after its beat 0, so that
  // the hold of a flit whose beats stop ends 13 cycles after it at the
  // latest. The verdict comes two cycles after the closing beat.
  localparam int HOLD_STALL = 12;
  localparam int HOLD_VERDICT = 2;
  localparam int HOLD_LIST = 12;

  typedef struct packed {
    logic        has_hdr;
    logic [31:0] hdr;
    logic        intact;
    int unsigned close_at;
    int unsigned serial;
    logic        passed;
  } landed_t;

  // A flit at E is owed the hold (must) until its verdict. From the verdict
  // on, the hold may leave it only if it is dropped (may_pass). A flit broken
  // by its beats is dropped anyway and may have the hold or not.
  typedef struct packed {
    logic        must;
    logic        may_pass;
    logic [1:0]  hdr_stack;
    int unsigned serial;
  } at_e_t;

  logic [3:0] hold_credit;

  assign hold_credit = 4'(sfb_credit_ok);

  function automatic bit holds_at_e(logic [31:0] hdr);
    return hdr[1:0] == TYPE_PAYLOAD && 32'(hdr[3:2]) < NUM_STACKS && hdr[11:4] == lrx_expected &&
        hold_credit[hdr[3:2]];
  endfunction

  // flits closed and not decided, and the flit still arriving
  landed_t     landed         [$];
  int unsigned landed_serial;
  logic        arriving;
  logic [31:0] arriving_hdr;
  int unsigned arriving_start;
  logic [ 1:0] arriving_next;
  logic        arriving_intact;
  logic        arriving_first;
  logic        arriving_in_order;
  logic        arriving_breaks;
  logic        arriving_fresh;

  // Any beat other than the next one in order, a skip beat or a too-early
  // closing beat ends the flit as a malformed one, and so does the end of the
  // active period. Beat 0 has index 0, so it never counts as in order.
  assign arriving_first = rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && rxeb_rd_tag[1:0] == 2'd0;
  assign arriving_in_order = rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] &&
      rxeb_rd_tag[1:0] == arriving_next;
  assign arriving_breaks = (rxeb_rd_valid && !arriving_in_order) || !lrx_enable;
  assign arriving_fresh = clock_count - arriving_start < HOLD_STALL;

  // flits at E in this cycle, oldest first
  at_e_t at_e_now       [HOLD_LIST];
  int    at_e_count_now;
  logic  hold_open_now;
  logic  hold_gap_now;
  logic  hold_full_now;

  always_comb begin
    at_e_count_now = 0;
    hold_open_now = lrx_enable && !lrx_clear;
    hold_gap_now = 1'b0;
    hold_full_now = 1'b0;
    for (int slot = 0; slot < HOLD_LIST; slot++) at_e_now[slot] = '0;
    if (hold_open_now) begin
      foreach (landed[index]) begin
        if (index == 0 && lrx_commit_valid) begin
          hold_gap_now = !lrx_commit_keep && landed[0].has_hdr && holds_at_e(landed[0].hdr);
        end else if (landed[index].has_hdr && holds_at_e(landed[index].hdr)) begin
          if (at_e_count_now < HOLD_LIST) begin
            at_e_now[at_e_count_now].must = landed[index].intact &&
                clock_count < landed[index].close_at + HOLD_VERDICT;
            at_e_now[at_e_count_now].may_pass = landed[index].intact &&
                clock_count >= landed[index].close_at + HOLD_VERDICT;
            at_e_now[at_e_count_now].hdr_stack = landed[index].hdr[3:2];
            at_e_now[at_e_count_now].serial = landed[index].serial;
            at_e_count_now++;
          end else begin
            hold_full_now = 1'b1;
          end
        end
      end
      if (arriving && arriving_fresh && holds_at_e(arriving_hdr)) begin
        if (at_e_count_now < HOLD_LIST) begin
          at_e_now[at_e_count_now].must = arriving_intact && !arriving_breaks;
          at_e_now[at_e_count_now].may_pass = 1'b0;
          at_e_now[at_e_count_now].hdr_stack = arriving_hdr[3:2];
          at_e_now[at_e_count_now].serial = 0;
          at_e_count_now++;
        end else begin
          hold_full_now = 1'b1;
        end
      end
    end
  end

  // the same list one cycle later, against the registered hold
  at_e_t                at_e_q       [HOLD_LIST];
  int                   at_e_count_q;
  logic                 hold_open_q;
  logic                 hold_gap_q;
  logic                 hold_full_q;
  logic                 hold_founded;
  logic                 hold_named;
  logic                 hold_owed;
  logic                 hold_blocked;
  logic [HOLD_LIST-1:0] hold_pass;
  logic                 hold_head_passed;

  // Decisions come in arrival order, so the hold names the oldest flit it
  // stands for. A dropped flit at E may take the hold down for the cycle
  // after its decision even with another flit at E behind it, which lets
  // mrt_txs see a hold end without a flit.
  always_comb begin
    hold_founded = hold_open_q && at_e_count_q != 0;
    hold_named = 1'b0;
    hold_owed = 1'b0;
    hold_blocked = 1'b0;
    hold_pass = '0;
    if (lrx_hold_valid) begin
      for (int slot = 0; slot < HOLD_LIST; slot++) begin
        if (slot < at_e_count_q && !hold_named && !hold_blocked) begin
          if (at_e_q[slot].hdr_stack == lrx_hold_stack) hold_named = 1'b1;
          else if (at_e_q[slot].must) hold_blocked = 1'b1;
          else hold_pass[slot] = at_e_q[slot].may_pass;
        end
      end
      if (!hold_named) hold_pass = '0;
    end else if (!hold_gap_q) begin
      for (int slot = 0; slot < HOLD_LIST; slot++) begin
        if (slot < at_e_count_q) begin
          if (at_e_q[slot].must) hold_owed = 1'b1;
          hold_pass[slot] = at_e_q[slot].may_pass;
        end
      end
    end
  end

  always_comb begin
    hold_head_passed = 1'b0;
    if (landed.size() != 0) begin
      hold_head_passed = landed[0].passed;
      for (int slot = 0; slot < HOLD_LIST; slot++) begin
        if (hold_pass[slot] && at_e_q[slot].serial == landed[0].serial) hold_head_passed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed.delete();
      landed_serial   <= 1;
      arriving        <= 1'b0;
      arriving_hdr    <= '0;
      arriving_start  <= 0;
      arriving_next   <= 2'd1;
      arriving_intact <= 1'b0;
      at_e_q          <= '{default: '0};
      at_e_count_q    <= 0;
      hold_open_q     <= 1'b0;
      hold_gap_q      <= 1'b0;
      hold_full_q     <= 1'b0;
    end else begin
      foreach (landed[index]) begin
        for (int slot = 0; slot < HOLD_LIST; slot++) begin
          if (hold_pass[slot] && at_e_q[slot].serial == landed[index].serial) landed[index].passed = 1'b1;
        end
      end
      if (lrx_commit_valid && landed.size() != 0) void'(landed.pop_front());
      if (closing) begin
        landed.push_back('{
            has_hdr: arriving,
            hdr: arriving_hdr,
            intact: arriving_intact && arriving_in_order && lrx_enable && arriving_fresh,
            close_at: clock_count,
            serial: landed_serial,
            passed: 1'b0
        });
        landed_serial <= landed_serial + 1;
      end

      if (arriving_first) begin
        arriving        <= 1'b1;
        arriving_hdr    <= rxeb_rd_hdr;
        arriving_start  <= clock_count;
        arriving_next   <= 2'd1;
        arriving_intact <= lrx_enable;
      end else if (closing) begin
        arriving <= 1'b0;
      end else if (arriving_breaks) begin
        arriving_intact <= 1'b0;
      end else if (rxeb_rd_valid) begin
        arriving_next <= arriving_next + 2'd1;
      end

      at_e_q       <= at_e_now;
      at_e_count_q <= at_e_count_now;
      hold_open_q  <= hold_open_now;
      hold_gap_q   <= hold_gap_now;
      hold_full_q  <= hold_full_now;
    end
  end

  a_hold_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_full_q)
  else $error("mrt_lrx_chk: more flits at E than the hold list keeps");

  // A duplicate or a flit behind a gap is never at E, so it never holds.
  a_hold_at_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_hold_valid |-> hold_founded)
  else $error("mrt_lrx: hold without an undecided payload flit at E with a credit");

  a_hold_stack :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_hold_valid && hold_founded |-> hold_named)
  else $error("mrt_lrx: hold names stack %0d, not the stack of the oldest flit at E", lrx_hold_stack);

  a_hold_until_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) !lrx_hold_valid |-> !hold_owed)
  else $error("mrt_lrx: hold fell while a flit at E waited for its verdict");

  a_hold_until_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_commit_valid && hold_head_passed |-> !lrx_commit_keep)
  else $error("mrt_lrx: flit %0d kept after the hold had left it", lrx_seq_dec);

  cp_hold_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      lrx_hold_valid && lrx_commit_valid && lrx_commit_keep);

  cp_hold_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      lrx_hold_valid && lrx_commit_valid && !lrx_commit_keep);

endmodule

bind mrt_lrx mrt_lrx_chk #(
    .NUM_STACKS(NUM_STACKS)
) u_mrt_lrx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .lrx_enable        (lrx_enable),
    .lrx_clear         (lrx_clear),
    .rxeb_rd_valid     (rxeb_rd_valid),
    .rxeb_rd_tag       (rxeb_rd_tag),
    .fdec_verdict_valid(fdec_verdict_valid),
    .lrx_commit_valid  (lrx_commit_valid),
    .lrx_commit_keep   (lrx_commit_keep),
    .lrx_commit_stack  (lrx_commit_stack),
    .sfb_credit_ok     (sfb_credit_ok),
    .sfb_commit_done   (sfb_commit_done),
    .lrx_ack_seq       (lrx_ack_seq),
    .lrx_nak_req       (lrx_nak_req),
    .lrx_nak_state     (lrx_nak_state),
    .txs_nak_sent      (txs_nak_sent),
    .lrx_expected      (lrx_expected),
    .lrx_seq_dec       (lrx_seq_dec),
    .lrx_decide_dec    (lrx_decide_dec),
    .lrx_good_dec      (lrx_good_dec),
    .lrx_nak_event_dec (lrx_nak_event_dec),
    .lrx_nak_clear_dec (lrx_nak_clear_dec),
    .lrx_nak_state_dec (lrx_nak_state_dec),
    .lrx_null_dec      (lrx_null_dec),
    .lrx_hdr_dec       (lrx_hdr_dec),
    .fdec_fixable      (fdec_fixable),
    .fdec_fix_valid    (fdec_fix_valid),
    .lrx_head_valid    (lrx_head_valid),
    .lrx_head_wait     (lrx_head_wait),
    .lrx_pend_wr       (lrx_pend_wr),
    .lrx_pend_rd       (lrx_pend_rd),
    .lrx_push_s2       (lrx_push_s2),
    .lrx_fix_accept    (lrx_fix_accept),
    .lrx_lane_left     (u_fix.lrx_lane_left),
    .rxeb_rd_hdr       (rxeb_rd_data[31:0]),
    .lrx_hold_valid    (lrx_hold_valid),
    .lrx_hold_stack    (lrx_hold_stack)
);
