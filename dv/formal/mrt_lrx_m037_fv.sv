// Mutant row M037 of mrt_lrx against the unit, by the row's stack select beside the unit's.
module mrt_lrx_m037_fv #(
    parameter NUM_STACKS = 4,
    parameter SEQ_W      = 8
) (
    input wire                  clk,
    input wire                  rst_in_n,
    input wire                  lrx_enable,
    input wire                  lrx_clear,
    input wire                  rxeb_rd_valid,
    input wire [           2:0] rxeb_rd_tag,
    input wire [         511:0] rxeb_rd_data,
    input wire                  fdec_verdict_valid,
    input wire                  fdec_clean,
    input wire                  fdec_fixable,
    input wire                  fdec_fix_valid,
    input wire [          31:0] fdec_fix_bytes,
    input wire [          31:0] fdec_fix_values,
    input wire [           2:0] fdec_fix_count,
    input wire [NUM_STACKS-1:0] sfb_credit_ok,
    input wire                  sfb_commit_done,
    input wire                  txs_nak_sent,
    input wire [          15:0] cfg_replay_timeout,
    input wire                  rply_outstanding,
    input wire                  rply_progress
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // reset in the first cycle, free after
  reg  started;
  wire rst_n = started & rst_in_n;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  mrt_lrx #(
      .NUM_STACKS(NUM_STACKS),
      .SEQ_W     (SEQ_W)
  ) u_lrx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lrx_enable           (lrx_enable),
      .lrx_clear            (lrx_clear),
      .rxeb_rd_valid        (rxeb_rd_valid),
      .rxeb_rd_tag          (rxeb_rd_tag),
      .rxeb_rd_data         (rxeb_rd_data),
      .fdec_verdict_valid   (fdec_verdict_valid),
      .fdec_clean           (fdec_clean),
      .fdec_fixable         (fdec_fixable),
      .fdec_fix_valid       (fdec_fix_valid),
      .fdec_fix_bytes       (fdec_fix_bytes),
      .fdec_fix_values      (fdec_fix_values),
      .fdec_fix_count       (fdec_fix_count),
      .lrx_commit_valid     (),
      .lrx_commit_keep      (),
      .lrx_commit_stack     (),
      .lrx_commit_fix       (),
      .lrx_commit_fix_bytes (),
      .lrx_commit_fix_values(),
      .lrx_commit_fix_hdr   (),
      .sfb_credit_ok        (sfb_credit_ok),
      .sfb_commit_done      (sfb_commit_done),
      .lrx_ack_seq          (),
      .lrx_nak_req          (),
      .lrx_nak_state        (),
      .txs_nak_sent         (txs_nak_sent),
      .lrx_cr_valid         (),
      .lrx_cr_stack         (),
      .lrx_cr_count         (),
      .lrx_rxack_valid      (),
      .lrx_rxack_seq        (),
      .lrx_rxack_nak        (),
      .cfg_replay_timeout   (cfg_replay_timeout),
      .rply_outstanding     (rply_outstanding),
      .rply_progress        (rply_progress),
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
      .lrx_err_framing      (),
      .lrx_duplicate        (),
      .lrx_nullified        (),
      .lrx_err_hdr          (),
      .lrx_corrected_count  (),
      .lrx_fix_lane_valid   (),
      .lrx_fix_lane         (),
      .lrx_hold_valid       (),
      .lrx_hold_stack       ()
  );

  // The row drops the s1 branch of the stack select, so a hold found at s1
  // takes the stack of lrx_hdr_held. We build the unit's select and the row's
  // from the same terms and check the unit's against the real one, so a
  // change to the unit's rule fails the check instead of leaving a stale proof.
  wire queued = u_lrx.lrx_hold_queued;
  wire [MRT_STACK_W-1:0] queued_stack = u_lrx.lrx_hold_queued_stack;
  wire hold_s2 = u_lrx.lrx_hold_s2;
  wire hold_s1 = u_lrx.lrx_hold_s1;
  wire [MRT_STACK_W-1:0] stack_s2 = u_lrx.lrx_hdr_s2[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
  wire [MRT_STACK_W-1:0] stack_s1 = u_lrx.lrx_hdr_s1[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
  wire [MRT_STACK_W-1:0] stack_held = u_lrx.lrx_hdr_held[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];

  wire [MRT_STACK_W-1:0] unit_next = queued ? queued_stack : hold_s2 ? stack_s2 :
      hold_s1 ? stack_s1 : stack_held;
  wire [MRT_STACK_W-1:0] row_next = queued ? queued_stack : hold_s2 ? stack_s2 : stack_held;

  always @(*) begin
    if (rst_n) begin
      assert (unit_next == u_lrx.lrx_hold_stack_next);
      assert (row_next == u_lrx.lrx_hold_stack_next);
    end
  end

endmodule
