Known issues
============

Each row is a missing feature, a missed target, a weakness or a test that
fails, with its reason. Failing tests listed here are also named in
``dv/tests/known_failing.txt``, so that ``make test`` reports them without
failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Correction path not connected
     - mrt_fdec_fix solves up to two symbol errors per codeword and passes its
       own tests (tb_fdec), but mrt_fdec still reports every flit with nonzero
       syndromes as uncorrectable, and the landing storage patch and the CRC
       update for corrected bytes are not built. Such a flit is NAKed and
       replayed instead. The CORRECTED counter and the lane counters' share of
       corrected symbols stay 0, and the 36-cycle limit for a corrected flit
       (DR-1) is not measured.
   * - Elastic buffer depth 4 at 300 ppm
     - tb_rxeb runs d4_ppmp300_* overflow and d4_ppmm300_* report overflow
       pulses at EB_DEPTH 4. Depths 8 and 16 hold at both signs (DR-9).
   * - Unbounded proofs of mrt_sfb and mrt_rply
     - make formal runs them as bounded checks only (depth 12 and 16). An
       unbounded pdr run did not decide within 7 and 30 minutes.
   * - Coverage target
     - make coverage does not exist yet, so line, branch and cover point
       figures are not measured.
   * - Mutants not yet in CI
     - make mutants has judged 15 of the 30 rows in dv/tests/mutants.tsv. 12
       were killed at the first run. M002 and M007 survived and are killed by
       checks added since (tb_sfb bypass rule, tb_txs flush_acked). M006 is
       equivalent and waived in dv/tests/mutants_waived.txt. Rows M015 and M017
       to M030 have not been run, so the target is not part of CI yet.
   * - Top-level parameter range
     - lint and elab cover NUM_STACKS 1, 2 and 4, SFB_DEPTH 16, 24 and 64,
       RPLY_DEPTH 32, 48, 64 and 128 and EB_DEPTH 4, 8 and 16, but top-level
       runs exist only for the default build, SFB_DEPTH 24 with RPLY_DEPTH 32,
       and NUM_STACKS 2 with SFB_DEPTH 16.
   * - Counterexamples of the models as directed tests
     - doc/models.rst lists them as directed cases. The idle-hop NOP and the
       take-back on a NAK have top-level or unit tests (tb_fwd fresh_nak,
       lp_nop, tb_txs NAK sweeps). The low-power ones also run against mrt_lpc
       alone in tb_lpc, and at the top level in tb_fwd lp_order_a, lp_order_b
       and lp_flit_at_grant, the last in a changed form (next row).
   * - Flit in flight at the low-power grant
     - A sideband message takes 256 cycles and a flit crosses a hop in about
       30, so a neighbor that keeps the confirmation rule cannot have a flit
       still in flight when the grant is decided. tb_fwd lp_flit_at_grant
       therefore has neighbor A send the flit just after the decision and
       confirm anyway, with B holding its acknowledgment, which gives the
       retimer the model's state at its second check.
   * - Same-cycle order of register requests
     - The ports do not show the cycle in which a sideband register request
       is served. tb_fwd sb_concurrent sweeps an APB access over 57 cycle
       offsets against a request from neighbor A and checks that every offset
       gives one order, the same for a write pair and for either read, with
       both orders seen. A before B is checked with both sidebands sampled in
       the same cycle. The APB-first rule within one cycle rests on the
       assertion in mrt_csr_chk.
   * - Newest low-power runs not yet run
     - tb_fwd lp_order_both, lp_timeout_zero, lp_en_cleared, lp_retrain,
       lp_wake_sb and lp_wake_detect, and the checks added with them for the
       further low-power rules, pass Verilator elaboration but have not been
       run. The other lp_ and sb_ runs passed against the first low-power
       RTL.
   * - Low-power answers are not timed
     - The specification gives no latency for LP_GRANT, LP_DECLINE (other
       than the timeout), LP_ENTER, LP_CANCEL or the wake, so the low-power
       tests of tb_fwd wait up to 20,000 cycles for each answer.
