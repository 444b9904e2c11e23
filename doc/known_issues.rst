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
   * - Unbounded proofs of mrt_sfb and mrt_rply
     - make formal runs them as bounded checks only (depth 12 and 16). An
       unbounded pdr run did not decide within 7 and 30 minutes.
   * - DROPPED counter
     - A link down can free an entry from the replay ring and one from the
       buffer queue in the same cycle. The counter then counts one of them.
   * - Flits arriving during a link-down drain
     - On link down the queues toward the hop are drained until they are
       empty, and a flit the upstream hop commits while the drain runs joins
       a queue and is dropped with the rest. The specification keeps flits
       that arrive after the link down. Entries freed from the replay ring
       return credit at once, so with a full buffer the upstream neighbor can
       land new flits before the drain ends. No test covers this yet.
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
       to M030 have not been run, so the target is not part of CI yet.
   * - Top-level parameter range
     - lint and elab cover NUM_STACKS 1, 2 and 4, SFB_DEPTH 16, 24 and 64,
       RPLY_DEPTH 32, 48, 64 and 128 and EB_DEPTH 4, 8 and 16, but top-level
       runs exist only for the default build, SFB_DEPTH 24 with RPLY_DEPTH 32,
       and NUM_STACKS 2 with SFB_DEPTH 16.
   * - Counterexamples of the models as directed tests
     - doc/models.rst lists them as directed cases. The idle-hop NOP and the
       take-back on a NAK have top-level or unit tests (tb_fwd fresh_nak,
       tb_txs NAK sweeps); the low-power ones wait for low power.
   * - Marginal lane under traffic
     - By the retrain rule of the specification, every committed flit and
       every ACK that frees a flit is progress and clears the ERR_LIMIT count.
       A lane whose error rate still lets most flits through therefore never
       retrains the hop onto a spare, and the hop keeps running with NAKs and
       replays. The lane counters count only during lane tests (and corrected
       symbols, which are not connected), so software sees such a lane only in
       the hop counters. tb_fwd marginal_lane holds its lane at a bit error
       rate of 0.1 until the retrain starts and at 0.002 during the lane test.
   * - Corrupted entry toward a busy hop
     - A flit committed from the far neighbor also counts as progress. While
       that neighbor keeps sending, a corrupted entry toward it is replayed on
       every timeout, the count of retrains without progress never grows, and
       the hop does not go down (R-4). tb_fwd link_down stops neighbor B's
       payload before it plants the fault.
   * - Repair of a lane with detect up
     - A lane that carries garbage while its detect stays up never aligns, so
       the lane test starts its window only at the 8,192-cycle limit. Such a
       retrain took 10,854 cycles in tb_fwd lane_loss_garbage and degrade8,
       against 2,946 for a lane that lost its detect (lane_loss_detect).
   * - Loss window of the reference model
     - tb_refmodel allows a flit toward a downed hop to be lost if it was sent
       before the neighbor of that hop cleared its state, which happens when
       TRN_DOWN arrives, some hundred cycles after the retimer's flush. A flit
       that lands and is dropped inside that window is not reported, so
       tb_fwd link_down does not cover the flush dropping newer flits.
