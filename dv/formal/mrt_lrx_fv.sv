// Formal harness for mrt_lrx: decision order with corrections, nullified flits, commit order and the ACK.
module mrt_lrx_fv #(
    parameter NUM_STACKS = 4,
    parameter SEQ_W      = 8,
    parameter COPY_MAX   = 0,
    parameter FIX_LIVE   = 1,
    parameter COVER_SET  = 0
) (
    input wire                  clk,
    input wire [          31:0] fv_hdr,
    input wire [          31:0] fv_crc,
    input wire                  fv_clean,
    input wire                  fv_fixable,
    input wire [           2:0] fv_fix_count,
    input wire [          31:0] fv_fix_bytes,
    input wire [          31:0] fv_fix_values,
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
  localparam FIX_SLOTS = MRT_FIX_SLOTS;
  localparam HDR_BYTES = MRT_HDR_W / MRT_SYM_W;

  // mrt_fdec timing: the correction result comes 8 cycles after a fixable verdict
  localparam FIX_LATENCY = 8;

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

  // received header of each flit, carried to its verdict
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

  // Verdicts and correction results, free within the mrt_fdec rules. With
  // FIX_LIVE at 0 no flit is fixable, which keeps the long sequence covers affordable.
  wire                       fdec_fixable = FIX_LIVE != 0 && fv_close_s2 && fv_fixable;
  wire                       fdec_clean = fv_clean && !fv_fixable;
  reg  [    FIX_LATENCY-1:0] fv_fix_run;
  wire                       fdec_fix_valid = fv_fix_run[FIX_LATENCY-1];
  wire [MRT_FIX_COUNT_W-1:0] fdec_fix_count = fdec_fix_valid ? fv_fix_count : 3'd0;
  wire [      MRT_FIX_W-1:0] fdec_fix_bytes = fdec_fix_valid ? fv_fix_bytes : 32'd0;
  wire [      MRT_FIX_W-1:0] fdec_fix_values = fdec_fix_valid ? fv_fix_values : 32'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_fix_run <= {FIX_LATENCY{1'b0}};
    else fv_fix_run <= {fv_fix_run[FIX_LATENCY-2:0], fdec_fixable};
  end

  genvar fix_slot;
  generate
    for (fix_slot = 0; fix_slot < FIX_SLOTS; fix_slot = fix_slot + 1) begin : g_fix_rule
      always @* begin
        if (fv_fix_count > fix_slot) begin
          assume (fv_fix_values[8*fix_slot+:8] != 8'd0);
        end else begin
          assume (fv_fix_values[8*fix_slot+:8] == 8'd0 && fv_fix_bytes[8*fix_slot+:8] == 8'd0);
        end
        if (fix_slot > 0 && fv_fix_count > fix_slot) begin
          assume (fv_fix_bytes[8*fix_slot+:8] != fv_fix_bytes[8*(fix_slot-1)+:8]);
          if (fix_slot > 1) assume (fv_fix_bytes[8*fix_slot+:8] != fv_fix_bytes[8*(fix_slot-2)+:8]);
          if (fix_slot > 2) assume (fv_fix_bytes[8*fix_slot+:8] != fv_fix_bytes[8*(fix_slot-3)+:8]);
        end
      end
    end
  endgenerate

  always @* assume (fv_fix_count <= FIX_SLOTS);

  // header change of the correction, by byte position
  reg     [MRT_HDR_W-1:0] fv_patch;
  integer                 slot_index;

  always @* begin
    fv_patch = {MRT_HDR_W{1'b0}};
    for (slot_index = 0; slot_index < FIX_SLOTS; slot_index = slot_index + 1) begin
      if (fdec_fix_bytes[8*slot_index+:8] < HDR_BYTES) begin
        fv_patch[8*fdec_fix_bytes[8*slot_index+:2]+:8] =
            fv_patch[8*fdec_fix_bytes[8*slot_index+:2]+:8] ^ fdec_fix_values[8*slot_index+:8];
      end
    end
  end

  // The sfb stub writes commits in order and holds at most PENDING_MAX unwritten.
  // With COPY_MAX set it writes like the sfb copy engine at its slowest: a
  // commit COPY_MAX cycles after its decision, or COPY_GAP cycles after the
  // write before it, whichever is later.
  localparam COPY_GAP = 4;

  wire                  lrx_commit_valid;
  wire                  lrx_commit_keep;
  wire [           1:0] lrx_commit_stack;
  wire [        SW-1:0] lrx_ack_seq;
  wire                  lrx_nak_req;
  wire                  lrx_nak_state;
  wire                  sfb_commit_done;
  wire                  txs_nak_sent;
  wire                  lrx_rxack_valid;
  wire [        SW-1:0] lrx_rxack_seq;
  wire                  lrx_rxack_nak;
  wire                  lrx_cr_valid;
  wire [NUM_STACKS-1:0] sfb_credit_ok;
  reg  [ PENDING_W-1:0] fv_pending;

  assign sfb_credit_ok = (fv_pending == PENDING_MAX) ? {NUM_STACKS{1'b0}} : fv_credit_ok;
  wire fv_copy_late;

  assign sfb_commit_done = (fv_done || fv_pending == PENDING_MAX || fv_copy_late) && (fv_pending != 0);
  assign txs_nak_sent = fv_nak_sent && lrx_nak_req;

  /* verilator lint_off PINCONNECTEMPTY */  // only the decision, commit and ACK side is checked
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
      .fdec_clean           (fdec_clean),
      .fdec_fixable         (fdec_fixable),
      .fdec_fix_valid       (fdec_fix_valid),
      .fdec_fix_bytes       (fdec_fix_bytes),
      .fdec_fix_values      (fdec_fix_values),
      .fdec_fix_count       (fdec_fix_count),
      .lrx_commit_valid     (lrx_commit_valid),
      .lrx_commit_keep      (lrx_commit_keep),
      .lrx_commit_stack     (lrx_commit_stack),
      .lrx_commit_fix       (),
      .lrx_commit_fix_bytes (),
      .lrx_commit_fix_values(),
      .lrx_commit_fix_hdr   (),
      .sfb_credit_ok        (sfb_credit_ok),
      .sfb_commit_done      (sfb_commit_done),
      .lrx_ack_seq          (lrx_ack_seq),
      .lrx_nak_req          (lrx_nak_req),
      .lrx_nak_state        (lrx_nak_state),
      .txs_nak_sent         (txs_nak_sent),
      .lrx_cr_valid         (lrx_cr_valid),
      .lrx_cr_stack         (),
      .lrx_cr_count         (),
      .lrx_rxack_valid      (lrx_rxack_valid),
      .lrx_rxack_seq        (lrx_rxack_seq),
      .lrx_rxack_nak        (lrx_rxack_nak),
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
      .lrx_err_framing      (),
      .lrx_duplicate        (),
      .lrx_nullified        (),
      .lrx_err_hdr          (),
      .lrx_corrected_count  (),
      .lrx_fix_lane_valid   (),
      .lrx_fix_lane         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Flits between verdict and decision, in arrival order, with the cycles
  // since their closing beat. A flit decided at its own verdict never enters.
  localparam Q_SLOTS = 8;
  localparam Q_PTR_W = 4;
  localparam AGE_W = 5;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] VERDICT_AGE = 2;
  localparam [AGE_W-1:0] FIX_DELAY = VERDICT_AGE + FIX_LATENCY + 1;
  localparam [Q_PTR_W-1:0] WAIT_MAX = 3;

  reg  [  Q_PTR_W-1:0] fv_q_wr;
  reg  [  Q_PTR_W-1:0] fv_q_rd;
  reg  [MRT_HDR_W-1:0] fv_q_hdr       [0:Q_SLOTS-1];
  reg  [  Q_SLOTS-1:0] fv_q_fix;
  reg  [  Q_SLOTS-1:0] fv_q_clean;
  reg  [  Q_SLOTS-1:0] fv_q_crc_ok;
  reg  [  Q_SLOTS-1:0] fv_q_crc_null;
  reg  [    AGE_W-1:0] fv_q_age       [0:Q_SLOTS-1];
  reg  [MRT_HDR_W-1:0] fv_fix_patch;

  wire [  Q_PTR_W-1:0] fv_q_count = fv_q_wr - fv_q_rd;
  wire                 fv_q_any = fv_q_count != 0;
  wire [          2:0] fv_q_head = fv_q_rd[2:0];
  wire                 fv_q_push = fv_close_s2 && (fv_q_any || fdec_fixable);

  // the flit decided now, with its header as corrected
  wire [MRT_HDR_W-1:0] fv_hdr_dec = fv_q_any ?
      (fv_q_hdr[fv_q_head] ^ (fv_q_fix[fv_q_head] ? fv_fix_patch : {MRT_HDR_W{1'b0}})) : fv_hdr_s2;
  wire [    AGE_W-1:0] fv_age_dec = fv_q_any ? fv_q_age[fv_q_head] : VERDICT_AGE;

  integer q_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_q_wr <= {Q_PTR_W{1'b0}};
      fv_q_rd <= {Q_PTR_W{1'b0}};
      fv_q_fix <= {Q_SLOTS{1'b0}};
      fv_q_clean <= {Q_SLOTS{1'b0}};
      fv_q_crc_ok <= {Q_SLOTS{1'b0}};
      fv_q_crc_null <= {Q_SLOTS{1'b0}};
      fv_fix_patch <= {MRT_HDR_W{1'b0}};
    end else begin
      if (fv_q_push) begin
        fv_q_wr <= fv_q_wr + 1'b1;
        fv_q_fix[fv_q_wr[2:0]] <= fdec_fixable;
        fv_q_clean[fv_q_wr[2:0]] <= fdec_clean;
        fv_q_crc_ok[fv_q_wr[2:0]] <= u_dut.lrx_crc_ok_s2;
        fv_q_crc_null[fv_q_wr[2:0]] <= u_dut.lrx_crc_null_s2;
      end
      if (lrx_commit_valid && fv_q_any) fv_q_rd <= fv_q_rd + 1'b1;
      if (fdec_fix_valid) fv_fix_patch <= fv_patch;
    end
  end

  always @(posedge clk) begin
    for (q_slot = 0; q_slot < Q_SLOTS; q_slot = q_slot + 1) begin
      if (fv_q_push && fv_q_wr[2:0] == q_slot) begin
        fv_q_hdr[q_slot] <= fv_hdr_s2;
        fv_q_age[q_slot] <= VERDICT_AGE + 1'b1;
      end else if (fv_q_age[q_slot] != AGE_MAX) begin
        fv_q_age[q_slot] <= fv_q_age[q_slot] + 1'b1;
      end
    end
  end

  // The correction check mrt_lrx_fix is cut in the script, and its outputs
  // follow its port timing here: the result of fdec_fix_valid one cycle
  // later, with the header of the queue head patched and an RS pass for a
  // non-zero count. Its CRC result stays free.
  reg                 fv_fix_done;
  reg                 fv_fix_rs_ok;
  reg [MRT_HDR_W-1:0] fv_fix_hdr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_fix_done <= 1'b0;
    else fv_fix_done <= fdec_fix_valid;
  end

  always @(posedge clk) begin
    if (fdec_fix_valid) begin
      fv_fix_rs_ok <= fdec_fix_count != 3'd0;
      fv_fix_hdr   <= u_dut.lrx_pend_hdr[u_dut.lrx_pend_rd[2:0]] ^ fv_patch;
    end
  end

  always @* begin
    if (rst_n) begin
      assume (u_dut.lrx_fix_done_s11 == fv_fix_done);
      if (fv_fix_done) begin
        assume (u_dut.lrx_fix_rs_ok_s11 == fv_fix_rs_ok);
        assume (u_dut.lrx_fix_hdr_s11 == fv_fix_hdr);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fv_fix_done) begin
      assert (fv_q_any && fv_q_fix[fv_q_head] && fv_q_age[fv_q_head] == FIX_DELAY);
      assert (fv_fix_hdr == (fv_q_hdr[fv_q_head] ^ fv_fix_patch));
    end
  end

  // Queue invariants for the induction. Queued flits closed four cycles
  // apart, and each correction in flight belongs to exactly one of them.
  reg     [FIX_LATENCY-1:0] fv_fix_owned;
  reg     [            2:0] fv_scan_slot;
  integer                   run_index;
  integer                   scan_index;

  always @* begin
    for (run_index = 0; run_index < FIX_LATENCY; run_index = run_index + 1) begin
      fv_fix_owned[run_index] = 1'b0;
      for (scan_index = 0; scan_index < Q_SLOTS; scan_index = scan_index + 1) begin
        fv_scan_slot = fv_q_rd[2:0] + scan_index[2:0];
        if (scan_index < fv_q_count && fv_q_fix[fv_scan_slot] &&
            fv_q_age[fv_scan_slot] == VERDICT_AGE + 1 + run_index) begin
          fv_fix_owned[run_index] = 1'b1;
        end
      end
    end
  end

  genvar q_index;
  generate
    for (q_index = 0; q_index < Q_SLOTS; q_index = q_index + 1) begin : g_queue
      wire [2:0] fv_slot = fv_q_rd[2:0] + q_index;
      wire fv_in_queue = q_index < fv_q_count;
      wire [AGE_W-1:0] fv_age = fv_q_age[fv_slot];

      always @(posedge clk) begin
        if (rst_n && fv_in_queue) begin
          assert (u_dut.lrx_pend_hdr[fv_slot] == fv_q_hdr[fv_slot]);
          assert (u_dut.lrx_pend_wait[fv_slot] == fv_q_fix[fv_slot]);
          assert (u_dut.lrx_pend_clean[fv_slot] == fv_q_clean[fv_slot]);
          assert (u_dut.lrx_pend_crc_ok[fv_slot] == fv_q_crc_ok[fv_slot]);
          assert (u_dut.lrx_pend_crc_null[fv_slot] == fv_q_crc_null[fv_slot]);
          assert (fv_age >= VERDICT_AGE + 1'b1 && fv_age + 4 * q_index <= FIX_DELAY);
          assert (fv_age[1:0] + 2'd3 == fv_idx);
          if (q_index > 0) assert (fv_age + 4 <= fv_q_age[fv_slot-1'b1]);
          if (q_index == 0) assert (fv_q_fix[fv_slot] || lrx_commit_valid);
          if (fv_q_fix[fv_slot] && fv_age < FIX_DELAY) assert (fv_fix_run[fv_age-VERDICT_AGE-1]);
          if (fv_q_fix[fv_slot] && fv_age == FIX_DELAY) assert (fv_fix_done);
        end
        if (rst_n && q_index < FIX_LATENCY && fv_fix_run[q_index]) assert (fv_fix_owned[q_index]);
      end
    end
  endgenerate

  // reference: E, commits unwritten and the last flit written
  reg [SW-1:0] fv_expected;
  reg [SW-1:0] fv_written;
  reg          fv_nak_req_q;
  reg          fv_nak_state_q;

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

  // Each kept flit, by the low bits of its sequence number: cycles since its
  // closing beat and since its decision, and whether it found no copy waiting.
  // The oldest unwritten flit is written+1 and the oldest not acknowledged is ack+1.
  localparam SLOT_W = 3;
  localparam [AGE_W-1:0] COPY_LIMIT = COPY_MAX;
  localparam [AGE_W-1:0] COPY_SPACING = COPY_GAP;
  localparam [AGE_W-1:0] ALONE_BOUND = COPY_MAX + 1;
  localparam [AGE_W-1:0] ACK_BOUND = FIX_DELAY + COPY_MAX + 1;

  reg  [AGE_W-1:0] fv_keep_age     [0:(1<<SLOT_W)-1];
  reg  [AGE_W-1:0] fv_copy_age     [0:(1<<SLOT_W)-1];
  reg  [AGE_W-1:0] fv_since_done;
  wire [   SW-1:0] fv_unwritten_seq = fv_written + 1'b1;
  wire [   SW-1:0] fv_unacked_seq = lrx_ack_seq + 1'b1;
  wire [   SW-1:0] fv_unacked = fv_expected - fv_unacked_seq;
  wire [AGE_W-1:0] fv_unwritten_age = fv_copy_age[fv_unwritten_seq[SLOT_W-1:0]];
  wire [AGE_W-1:0] fv_unacked_age = fv_keep_age[fv_unacked_seq[SLOT_W-1:0]];
  wire [AGE_W-1:0] fv_unacked_copy_age = fv_copy_age[fv_unacked_seq[SLOT_W-1:0]];
  reg  [(1<<SLOT_W)-1:0] fv_alone;

  assign fv_copy_late = (COPY_MAX != 0) && fv_unwritten_age >= COPY_LIMIT &&
      fv_since_done >= COPY_SPACING;

  integer slot;

  always @(posedge clk) begin
    if (!rst_n || sfb_commit_done) fv_since_done <= {{(AGE_W - 1) {1'b0}}, 1'b1};
    else if (fv_since_done != AGE_MAX) fv_since_done <= fv_since_done + 1'b1;

    for (slot = 0; slot < (1 << SLOT_W); slot = slot + 1) begin
      if (lrx_commit_keep && fv_expected[SLOT_W-1:0] == slot[SLOT_W-1:0]) begin
        fv_keep_age[slot] <= fv_age_dec + 1'b1;
        fv_copy_age[slot] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        fv_alone[slot] <= fv_pending == 0 || (fv_pending == 1 && sfb_commit_done);
      end else begin
        if (fv_keep_age[slot] != AGE_MAX) fv_keep_age[slot] <= fv_keep_age[slot] + 1'b1;
        if (fv_copy_age[slot] != AGE_MAX) fv_copy_age[slot] <= fv_copy_age[slot] + 1'b1;
      end
    end
  end

  // Invariants of the stub schedule for the induction of the ACK bounds,
  // over the unwritten flits from the oldest on: each decided 2 to
  // FIX_DELAY cycles after its closing beat, closing beats four apart, the
  // oldest written by cycle ACK_BOUND - 1, and a flit that found no copy
  // waiting is the oldest and has seen no write since its decision.
  genvar unwritten_index;
  generate
    for (unwritten_index = 0; unwritten_index < PENDING_MAX; unwritten_index = unwritten_index + 1) begin : g_unwritten
      wire [SW-1:0] fv_seq = fv_written + 1'b1 + unwritten_index;
      wire [SW-1:0] fv_seq_next = fv_seq + 1'b1;
      // one bit wider, so that the sums below cannot wrap
      wire [AGE_W:0] fv_age = fv_keep_age[fv_seq[SLOT_W-1:0]];
      wire [AGE_W:0] fv_copy = fv_copy_age[fv_seq[SLOT_W-1:0]];
      wire [AGE_W:0] fv_age_next = fv_keep_age[fv_seq_next[SLOT_W-1:0]];
      wire [AGE_W:0] fv_copy_next = fv_copy_age[fv_seq_next[SLOT_W-1:0]];
      wire [AGE_W:0] fv_since = fv_since_done;

      always @(posedge clk) begin
        if (rst_n && COPY_MAX != 0 && unwritten_index < fv_pending) begin
          assert (fv_age >= fv_copy + VERDICT_AGE && fv_age <= fv_copy + FIX_DELAY);
          assert (fv_age[1:0] + 2'd3 == fv_idx);
          if (unwritten_index + 1 == fv_pending && fv_q_any) assert (fv_age > {1'b0, fv_q_age[fv_q_head]});
          if (unwritten_index + 1 < fv_pending) begin
            assert (fv_age_next + 4 <= fv_age && fv_copy_next < fv_copy);
          end
          if (unwritten_index == 0) begin
            assert (fv_age < ACK_BOUND && fv_age <= fv_since + ACK_BOUND - 5);
            if (fv_alone[fv_seq[SLOT_W-1:0]]) assert (fv_since >= fv_copy);
          end else begin
            assert (!fv_alone[fv_seq[SLOT_W-1:0]]);
          end
        end
      end
    end
  endgenerate

  // the decided flit, from the harness copy of its header
  wire [SW-1:0] fv_seq_dec = fv_hdr_dec[MRT_HDR_SEQ_LSB+:SW];
  wire [1:0] fv_stack_dec = fv_hdr_dec[MRT_HDR_STACK_LSB+:MRT_HDR_STACK_W];
  wire fv_payload_dec = fv_hdr_dec[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W] == MRT_TYPE_PAYLOAD;
  wire fv_stack_ok_dec = 32'(fv_stack_dec) < NUM_STACKS;
  wire [SW-1:0] fv_dist_dec = fv_seq_dec - fv_expected;
  wire fv_ahead_dec = fv_dist_dec != {SW{1'b0}} && fv_dist_dec < SEQ_HALF;

  // Framing, RS and CRC results are taken from the unit, so the harness only
  // judges good payload flits with a legal stack by their sequence number.
  wire fv_judged = u_dut.lrx_decide_dec && u_dut.lrx_good_dec && fv_payload_dec && fv_stack_ok_dec;

  // Nullified flits. The cut CRC checks may report the complement for any
  // flit, clean or corrected, and the harness carries that result, as the
  // checks gave it, to the decision on its own.
  wire fv_head_fix = fv_q_any && fv_q_fix[fv_q_head];
  wire fv_rs_ok_dec = fv_head_fix ? fv_fix_rs_ok : fv_q_any ? fv_q_clean[fv_q_head] : fdec_clean;
  wire fv_crc_ok_dec = fv_head_fix ? u_dut.lrx_fix_crc_ok_s11 :
      fv_q_any ? fv_q_crc_ok[fv_q_head] : u_dut.lrx_crc_ok_s2;
  wire fv_crc_null_dec = fv_head_fix ? u_dut.lrx_fix_crc_null_s11 :
      fv_q_any ? fv_q_crc_null[fv_q_head] : u_dut.lrx_crc_null_s2;
  wire fv_null_dec = u_dut.lrx_decide_dec && u_dut.lrx_formed_dec && fv_rs_ok_dec &&
      !fv_crc_ok_dec && fv_crc_null_dec;
  wire [1:0] fv_type_dec = fv_hdr_dec[MRT_HDR_TYPE_LSB+:MRT_HDR_TYPE_W];
  wire fv_known_dec = fv_type_dec == MRT_TYPE_PAYLOAD || fv_type_dec == MRT_TYPE_NOP;

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      // decisions in arrival order, each on the header as corrected, every
      // flit decided at most FIX_DELAY cycles after its closing beat
      assert (!lrx_commit_valid || fv_q_any || fv_close_s2);
      assert (!lrx_commit_valid || u_dut.lrx_hdr_dec == fv_hdr_dec);
      assert (!fv_q_any || fv_age_dec <= FIX_DELAY);
      assert (fv_q_count <= WAIT_MAX);
      assert (!fdec_fix_valid || (fv_q_any && fv_q_fix[fv_q_head]));

      // the unit queue holds the same flits
      assert (u_dut.lrx_pend_wr - u_dut.lrx_pend_rd == fv_q_count);
      assert (u_dut.lrx_pend_rd[2:0] == fv_q_rd[2:0]);

      // flits close every fourth cycle
      assert (!fv_close_s2 || fv_idx == 2'd1);
      assert (!fv_close_s1 || fv_idx == 2'd0);

      // header pipeline to the verdict
      assert (u_dut.lrx_hdr_held == fv_hdr_held);
      assert (u_dut.lrx_close_s1 == fv_close_s1 && u_dut.lrx_close_s2 == fv_close_s2);
      assert (u_dut.lrx_hdr_s1 == fv_hdr_s1);
      assert (!fv_close_s2 || u_dut.lrx_hdr_s2 == fv_hdr_s2);

      // queue contents, corrections in flight and the result they give

      // commits in order: the committed flit is E, and E is the reference
      assert (!lrx_commit_keep || fv_seq_dec == fv_expected);
      assert (u_dut.lrx_expected == fv_expected);

      // nothing lost: the flit E with a credit is kept
      if (fv_judged && fv_dist_dec == {SW{1'b0}} && fv_credit_ok[fv_stack_dec] &&
          fv_pending != PENDING_MAX) begin
        assert (lrx_commit_keep);
      end

      // a flit ahead of E is a gap with a NAK, one behind is a duplicate without
      if (fv_judged && fv_ahead_dec) begin
        assert (u_dut.lrx_gap_dec && u_dut.lrx_nak_event_dec && !u_dut.lrx_duplicate_dec);
      end
      if (fv_judged && fv_dist_dec >= SEQ_HALF) begin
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

      // ACK bounds: a kept flit that found no copy waiting is named by the
      // ACK COPY_MAX + 1 cycles after its decision at the latest, and every
      // kept flit, behind a correction or not, ACK_BOUND cycles after its
      // closing beat at the latest
      if (COPY_MAX != 0 && fv_unacked != {SW{1'b0}}) begin
        assert (!fv_alone[fv_unacked_seq[SLOT_W-1:0]] || fv_unacked_copy_age < ALONE_BOUND);
        assert (fv_unacked_age < ACK_BOUND);
      end

      // no second NAK while in NAK state
      assert (!(lrx_nak_req && !fv_nak_req_q && fv_nak_state_q));

      // A nullified flit is never kept, raises no NAK, leaves the NAK state
      // and E alone and is neither an error nor a duplicate. Its ACK, NAK and
      // credit fields are used as from a NOP when its type is known, and
      // ignored when it is reserved.
      if (fv_null_dec) begin
        assert (lrx_commit_valid && !lrx_commit_keep);
        assert (!u_dut.lrx_nak_event_dec && !u_dut.lrx_nak_clear_dec);
        assert (u_dut.lrx_nak_state_dec == lrx_nak_state);
        assert (!u_dut.lrx_duplicate_dec && !u_dut.lrx_gap_dec && !u_dut.lrx_nop_behind_dec);
        assert (!u_dut.lrx_crc_fail_dec && !u_dut.lrx_type_bad_dec && !u_dut.lrx_stack_bad_dec);
        assert (lrx_rxack_valid == fv_known_dec);
        assert (!fv_known_dec || (lrx_rxack_seq == fv_hdr_dec[MRT_HDR_ACK_LSB+:SW] &&
                                  lrx_rxack_nak == fv_hdr_dec[MRT_HDR_NAK_BIT]));
        assert (fv_known_dec || (!lrx_cr_valid && !u_dut.lrx_cr_bad_dec));
      end
      assert (!u_dut.lrx_null_dec || fv_null_dec);

      // The harness sends no too-early closing beat (tag MRT_TAG_EARLY_CLOSE),
      // so the framing event logic stays idle. Stating it keeps the
      // induction out of states no input can reach.
      assert (!u_dut.lrx_early_s1 && !u_dut.lrx_early_s2 && (u_dut.lrx_pend_early == '0));

      // Cover sets: 0 without corrections, a NAK after two writes, a
      // commit, a duplicate and a gap across the wrap of E. 1 with
      // corrections, a commit with two writes pending, three flits waiting
      // behind a correction and a clean flit committed from behind one. 2 a
      // kept flit at the ACK bound. Two writes pending need back-to-back
      // commits, which only a correction gives.
      if (COVER_SET == 0) begin
        cover (fv_written == SEQ_TWO && !fv_nak_state_q && lrx_nak_req);
        cover (lrx_commit_keep && fv_expected == {SW{1'b1}});
        cover (fv_judged && fv_dist_dec >= SEQ_HALF && fv_seq_dec > fv_expected);
        cover (fv_judged && fv_ahead_dec && fv_seq_dec < fv_expected);
        cover (fv_null_dec && lrx_rxack_nak && lrx_nak_state && fv_dist_dec == {SW{1'b0}});
      end
      if (COVER_SET == 1) begin
        cover (lrx_commit_keep && fv_expected == SEQ_TWO && fv_pending == 3'd2);
        cover (lrx_commit_keep && fv_q_any && fv_q_fix[fv_q_head] && fv_q_count == WAIT_MAX);
        cover (lrx_commit_keep && fv_q_any && !fv_q_fix[fv_q_head] && fv_pending == 3'd2);
        cover (fv_null_dec && fv_head_fix && fv_known_dec);
      end
      if (COVER_SET == 2) begin
        cover (COPY_MAX != 0 && fv_unacked != {SW{1'b0}} && fv_unacked_age == ACK_BOUND - 1'b1);
      end
    end
  end

endmodule
