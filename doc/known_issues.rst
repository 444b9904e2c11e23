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
   * - Flits waiting behind a correction over 36 cycles
     - tb_fwd fix_latency fails. Flits that arrive while a corrected flit
       waits are forwarded up to 44 cycles after their first beat, over the
       limit of 36. Not yet analysed. Note that such a flit is decided one
       cycle after the corrected one, while the bypass offers one flit per 5
       cycles, so it is read through the landing read path instead.
   * - Closing beats less than four beats apart behind a correction
     - mrt_lrx holds flits behind a correction for up to 9 cycles in a queue
       of 8, one per landing slot. Well-formed flits need four beats each, so
       at most three wait at once. Only closing beats left alone by repeated
       elastic buffer overflows can come closer, and a long run of them
       behind a correction would overflow the landing ring and the queue. The
       bound checkers of mrt_sfb and mrt_lrx flag it. No test produces it.
   * - Timing of the corrected-CRC check not measured
     - The registered stage of mrt_lrx_fix (byte position table lookup, error
       value products, sum and zero test) is 25 two-input gate levels deep and
       about 21,000 such gates per port after Yosys and ABC (ltp). make synth
       has not timed it at the ASAP7 slow corner yet.
   * - Low power not built
     - LP messages reach mrt_trn and are ignored, LP_STATUS reads 0, and
       CTRL.LP_EN, CTRL.WAKE and LP_CFG have no effect. The rules (DR-6, R-2)
       are in the specification and checked in the hop model only.
   * - Elastic buffer depth 4 at 300 ppm
     - tb_rxeb runs d4_ppmp300_* overflow and d4_ppmm300_* report overflow
       pulses at EB_DEPTH 4. Depths 8 and 16 hold at both signs (DR-9).
   * - Unbounded proofs of mrt_sfb and mrt_rply
     - make formal runs them as bounded checks only (depth 12 and 16). An
       unbounded pdr run did not decide within 7 and 30 minutes.
   * - DROPPED counter
     - A link down can free an entry from the replay ring and one from the
       buffer queue in the same cycle. The counter then counts one of them.
   * - FLITS_TX after a take-back
     - A new flit taken back by a NAK before its first beat left is counted as
       a replay when it goes out, so FLITS_TX can read low.
   * - Coverage target
     - make coverage does not exist yet, so line, branch and cover point
       figures are not measured.
   * - Mutants not yet in CI
     - make mutants has judged 15 of the 30 rows in dv/tests/mutants.tsv. 12
       were killed at the first run. M002 and M007 survived and are killed by
       checks added since (tb_sfb bypass rule, tb_txs flush_acked). M006 is
       equivalent and waived in dv/tests/mutants_waived.txt. Rows M015 and M017
       to M030 have not been run, so the target is not part of CI yet. The
       line of M011 (the tie-off of the correction outputs) is gone since the
       correction path was connected.
   * - Top-level parameter range
     - lint and elab cover NUM_STACKS 1, 2 and 4, SFB_DEPTH 16, 24 and 64,
       RPLY_DEPTH 32, 48, 64 and 128 and EB_DEPTH 4, 8 and 16, but top-level
       runs exist only for the default build, SFB_DEPTH 24 with RPLY_DEPTH 32,
       and NUM_STACKS 2 with SFB_DEPTH 16.
   * - Counterexamples of the models as directed tests
     - doc/models.rst lists them as directed cases. The idle-hop NOP and the
       take-back on a NAK have top-level or unit tests (tb_fwd fresh_nak,
       tb_txs NAK sweeps); the low-power ones wait for low power.
   * - tb_fwd/fix_credit expects 8 held flits
     - The test assumes neighbor A gets credit for all 40 stack 1 flits while
       B holds stack 1 back, so that the retimer holds 8. The retimer granted
       36, which the credit rules allow, held 4 and forwarded all 4 on the
       count carried by the corrected flit. The check must take the number
       the retimer holds instead of 8, so the run fails on the test, not on
       the design.
   * - Bit error runs at 1e-6
     - tb_fwd errors and errors_width8 end after about 20,000 cycles, so hop A
       sees two to four bit errors and at most one burst. The counter checks
       (CORRECTED, lane counters, UNCORRECTABLE, CRC_FAIL, NAK_SENT) get more
       events from errors_dense (2e-5 on both receive channels, random lane
       routing) and errors_long.
