// Commit order, credit use, ACK and NAK rules of mrt_lrx.
module mrt_lrx_chk #(
    parameter int NUM_STACKS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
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
    input logic                  fdec_fixable,
    input logic                  fdec_fix_valid,
    input logic                  lrx_head_valid,
    input logic                  lrx_head_wait,
    input logic [           3:0] lrx_pend_wr,
    input logic [           3:0] lrx_pend_rd,
    input logic                  lrx_push_s2,
    input logic                  lrx_fix_accept,
    input logic [           2:0] lrx_lane_left
);

  localparam int TAG_SKIP = 2;
  localparam logic [1:0] IDX_CLOSE = 2'd3;
  localparam int PENDING_W = 9;
  localparam int PEND_SLOTS = 8;
  localparam int CLEAN_DELAY = 2;
  localparam int FIX_DELAY = 11;
  localparam int AGE_W = 5;

  logic closing;
  assign closing = rxeb_rd_valid && !rxeb_rd_tag[TAG_SKIP] && (rxeb_rd_tag[1:0] == IDX_CLOSE);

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_count <= 0;
      close_cycle.delete();
    end else begin
      clock_count <= clock_count + 1;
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

  a_done_has_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sfb_commit_done |-> copies != 0 || lrx_commit_keep)
  else $error("mrt_lrx: sfb_commit_done with no commit outstanding");

  // NAK
  a_nak_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_nak_req && !txs_nak_sent && !lrx_clear |=> lrx_nak_req)
  else $error("mrt_lrx: NAK request dropped before it was sent");

  a_nak_once :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lrx_nak_req
  ) |-> $past(
      !lrx_nak_state
  ) && lrx_nak_state)
  else $error("mrt_lrx: second NAK while in NAK state");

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

  cp_err_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) cov_duplicate);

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

endmodule

bind mrt_lrx mrt_lrx_chk #(
    .NUM_STACKS(NUM_STACKS)
) u_mrt_lrx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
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
    .fdec_fixable      (fdec_fixable),
    .fdec_fix_valid    (fdec_fix_valid),
    .lrx_head_valid    (lrx_head_valid),
    .lrx_head_wait     (lrx_head_wait),
    .lrx_pend_wr       (lrx_pend_wr),
    .lrx_pend_rd       (lrx_pend_rd),
    .lrx_push_s2       (lrx_push_s2),
    .lrx_fix_accept    (lrx_fix_accept),
    .lrx_lane_left     (u_fix.lrx_lane_left)
);
