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
   * - Low power not built
     - LP messages reach mrt_trn and are ignored, LP_STATUS reads 0, and
       CTRL.LP_EN, CTRL.WAKE and LP_CFG have no effect. The rules (DR-6, R-2)
       are in the specification and checked in the hop model only.
   * - Elastic buffer depth 4 at 300 ppm
     - tb_rxeb runs d4_ppmp300_* overflow and d4_ppmm300_* report overflow
       pulses at EB_DEPTH 4. Depths 8 and 16 hold at both signs (DR-9).
   * - Unbounded proof of mrt_sfb
     - make formal checks mrt_sfb (SFB_DEPTH 16, NUM_STACKS 2) as a bounded
       proof of depth 12 only. An unbounded pdr run did not decide within 7
       minutes. A k-induction at depth 10 fails on the entry count
       assertions, because the contents of the free list and the stack
       queues need invariants that are not written yet. mrt_rply is proved
       by k-induction at depth 6 (RPLY_DEPTH 3).
   * - Sequence numbers in the proofs
     - MRT_SEQ_W is a constant of mrt_defs.vh, so the mrt_lrx and mrt_rply
       proofs run with 8-bit sequence numbers and not at 3 bits.
   * - DROPPED counter
     - A link down can free an entry from the replay ring and one from the
       buffer queue in the same cycle. The counter then counts one of them.
   * - FLITS_TX after a take-back
     - A new flit taken back by a NAK before its first beat left is counted as
       a replay when it goes out, so FLITS_TX can read low.
   * - Coverage target
     - make coverage does not exist yet, so line, branch and cover point
       figures are not measured.
   * - Mutant run time in CI
     - make mutants is part of CI. Each row of dv/tests/mutants.tsv names the
       one run that kills it, and the unmutated result of that run comes
       from make test. All 29 rows that are not waived are killed by their
       named run (M003 needed tb_sfb d64s4_flush_s9, since the fault only
       touches the flush drain), and M006 is equivalent and waived in
       dv/tests/mutants_waived.txt. A row costs one unit build and one run,
       61 to 99 s each at three in parallel on a loaded shared machine, so
       the target adds several minutes to CI. It has not been timed on an
       idle machine, and the ten-minute CI budget may be exceeded.
   * - Top-level parameter range
     - lint and elab cover every end of the ranges (NUM_STACKS 1 and 4,
       SFB_DEPTH 16 and 64, RPLY_DEPTH 32 and 128, EB_DEPTH 4 and 16) at
       mrt_top and at the units. tb_fwd range_low (NUM_STACKS 1, SFB_DEPTH
       16, RPLY_DEPTH 32), range_high (RPLY_DEPTH 128, EB_DEPTH 16, with
       NUM_STACKS 4 and SFB_DEPTH 64), range_eb4 (EB_DEPTH 4 at +300 and -300
       ppm), range_skip256 and range_skip4096 run short random traffic at
       these ends. Their builds did not finish on the shared machine before
       they were added, so they have not passed yet and are listed in
       dv/tests/known_failing.txt until they do. Note that tb_rxeb already
       overflows at EB_DEPTH 4 and 300 ppm.
   * - Counterexamples of the models as directed tests
     - doc/models.rst lists them as directed cases. The ACK during a replay
       and the idle-hop NOP have directed unit tests (tb_txs ack_in_replay16
       and ack_in_replay8, tb_lrx idle_nak). The replay worst cases at 8 and
       16 lanes are held only by the 12-cycle bound of the tb_txs NAK sweeps
       and have no directed test, and the low-power ones wait for low power.
