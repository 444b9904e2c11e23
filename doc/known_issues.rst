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
     - tb_fwd fix_latency fails. In a burst led by a corrected flit, the
       corrected flit takes the bypass and the three flits queued behind it
       are decided one per cycle, so they must be read from the sfb. When
       the corrected flit frees its transmit buffer in an odd cycle, no read
       can start (reads are accepted only in even cycles), and the next flit
       of its stack, decided meanwhile, is on the bypass and takes the buffer.
       The round robin then moves on from that stack, so one more later flit
       goes ahead as well, and the last flit queued behind the correction
       loses two slots. It leaves 40 to 44 cycles after its first beat. A
       fix must keep a bypass flit from taking a freed buffer while an older
       queue head of another stack only waits for the read phase, and has to
       be checked against the clean latency and throughput runs.
   * - Credit carried in a corrected header (tb_fwd fix_credit)
     - tb_fwd fix_credit fails because of its setup, not because of the
       correction. The test expects the retimer to hold 8 flits of stack 1
       while neighbor B stalls that stack, but only 4 are held. The other
       three stacks carry no traffic and keep their pool share as granted
       credit (20 entries each, 64 in total), which the credit rules allow,
       so stack 1 is left with its reserve of 4 and neighbor A has sent 36 of
       its 40 flits when the check runs. The count in the corrected header
       (64 for stack 1) is taken, since all 4 held flits reach B while B
       sends only CRC failures, and CORRECTED and the lane counters are
       right.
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
   * - Elastic buffer depth 4 at 300 ppm (missed target)
     - tb_rxeb runs d4_ppmp300_* overflow and d4_ppmm300_* report overflow
       pulses at EB_DEPTH 4 at 16 lanes. Every depth-4 top-level run fails
       with it (tb_top eb4_*, tb_fwd latency_eb4, range_eb4,
       retrain_rx_reset_eb4), and at 8 lanes (tb_fwd flow_eb4_width8_plus and
       _minus) the fault ends in the beat order assertion of mrt_rxln.
       Depths 8 and 16 hold at both signs (DR-9). With a beat in every cycle,
       a two-flop synchronizer hides two to three beats, so a 4-deep buffer
       has no beat of margin once the read side may only read what its
       synchronized write pointer shows. A second design met the target in
       simulation by reading slots before their write was visible, with a lap
       stored in each slot to tell a stale beat from the expected one. It was
       not taken, because such a read samples flops launched by an
       asynchronous clock while they may be changing, which no timing
       constraint can make safe. Best figure: depth 8 at 300 ppm of either
       sign at every tested skip interval.
   * - Forwarding latency at EB_DEPTH 16 (missed target)
     - tb_fwd latency_eb16 measures 25 cycles for clean flits at EB_DEPTH 16
       against the limit of 24, because the deeper buffer runs at a higher
       fill. The default depth of 8 stays within 24.
   * - Wake at 8 lanes
     - tb_fwd lp_order_width8 fails on the beat order assertion in the
       mrt_rxln checker of port B after both hops wake from low power with
       neighbor B at 8 lanes. The same runs at 16 lanes pass. Not analysed.
   * - Marginal lane with the correction path
     - tb_fwd marginal_lane expects hop B to retrain when NAKs reach
       RETRAIN_CFG.ERR_LIMIT. With the correction path connected most bad
       flits on that lane are corrected, and every corrected flit is
       progress, so the count never reaches the limit and the hop does not
       retrain (see the next rows on the progress rule).
   * - Flits arriving during a link-down drain
     - On link down the queues toward the hop are drained until they are
       empty, and a flit the upstream hop commits while the drain runs joins
       a queue and is dropped with the rest. The specification keeps flits
       that arrive after the link down. Entries freed from the replay ring
       return credit at once, so with a full buffer the upstream neighbor can
       land new flits before the drain ends. No test covers this yet.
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
   * - Coverage target
     - make coverage does not exist yet, so line, branch and cover point
       figures are not measured.
   * - CI run time
     - The ten-minute aim is not met. make test with JOBS=8 took 926 s and
       5,330 CPU-s for 321 runs in 37 builds, while other jobs added a load of
       about 2 (load average 9.5 to 10 during the run). The CPU time alone
       fills 8 cores for 11 minutes, so make test cannot reach the aim without
       cheaper builds. In an earlier full run under a load average of 12 to
       14, make lint took 60 s, make elab 35 s and make mutants 287 s. We
       changed the following. Each tb_fwd test group starts from its own
       initial block, so Verilator makes one coroutine per group, and files
       that hold mostly initial-block code are compiled without optimization.
       The lp group is still one 14 MB file. One tb_fwd build with two jobs
       now takes 275 s instead of 317 s (measured side by side), but its CPU
       time stays near 405 s. Builds and runs share one make and its JOBS
       slots, the largest testbenches first. The lint and elab builds run in
       parallel. tb_fwd needs five builds instead of seven, because
       random_small and random_stacks2 share one (NUM_STACKS 2, SFB_DEPTH 16,
       RPLY_DEPTH 32) and the EB_DEPTH 16 runs moved to the RPLY_DEPTH 128
       build. The EB_DEPTH 4 runs keep their own build. When they were moved
       to the range_low parameters, range_low failed at EB_DEPTH 4 and 0 ppm
       (the hops retrained every 43 us until the link went down) and
       retrain_rx_reset_eb4 failed a credit check (stack 0 of port B granted
       12 flits with none acknowledged, limit 10).
   * - Mutant table
     - make mutants is part of CI. Each row of dv/tests/mutants.tsv names the
       one run that kills it, and the unmutated result of that run comes
       from make test. The table holds 30 rows. M011 and M018 left it when
       their lines went away, and M031 (control, mrt_sfb_land.v) and M032
       (datapath, mrt_lrx_fix.v) were drawn from the correction-path files
       with the --files option of scripts/mutants.py. Both were first run
       against their whole unit run lists (scripts/mutants.py run M031 M032).
       M031 failed all 25 tb_sfb runs on the landing overflow assertion and
       M032 failed the four corrected runs of tb_lrx, so no new test was
       needed, and their test column now names one of those runs. In make
       mutants after a full make test, 29 rows are killed by their named run
       and M006 is waived as equivalent (dv/tests/mutants_waived.txt).
   * - Top-level parameter range
     - lint and elab cover every end of the ranges (NUM_STACKS 1 and 4,
       SFB_DEPTH 16 and 64, RPLY_DEPTH 32 and 128, EB_DEPTH 4 and 16) at
       mrt_top and at the units. tb_fwd range_low (NUM_STACKS 1, SFB_DEPTH
       16, RPLY_DEPTH 32), range_high (RPLY_DEPTH 128, EB_DEPTH 16),
       range_skip256 and range_skip4096 pass. range_eb4 fails with the
       elastic buffer at depth 4 (row above).
   * - Counterexamples of the models as directed tests
     - doc/models.rst lists them as directed cases. The ACK during a replay
       and the idle-hop NOP have directed unit tests (tb_txs ack_in_replay16
       and ack_in_replay8, tb_lrx idle_nak). The replay worst cases at 8 and
       16 lanes are held only by the 12-cycle bound of the tb_txs NAK sweeps
       and have no directed test, and the low-power ones run against mrt_lpc
       alone in tb_lpc and at the top level in tb_fwd lp_order_a, lp_order_b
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
   * - Low-power answers are not timed
     - The specification gives no latency for LP_GRANT, LP_DECLINE (other
       than the timeout), LP_ENTER, LP_CANCEL or the wake, so the low-power
       tests of tb_fwd wait up to 20,000 cycles for each answer.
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
   * - Bit error runs at 1e-6
     - tb_fwd errors and errors_width8 end after about 20,000 cycles, so hop A
       sees two to four bit errors and at most one burst. The counter checks
       (CORRECTED, lane counters, UNCORRECTABLE, CRC_FAIL, NAK_SENT) get more
       events from errors_dense (2e-5 on both receive channels, random lane
       routing) and errors_long.
   * - Loss window of the reference model
     - tb_refmodel allows a flit toward a downed hop to be lost if it was sent
       before the neighbor of that hop cleared its state, which happens when
       TRN_DOWN arrives, some hundred cycles after the retimer's flush. A flit
       that lands and is dropped inside that window is not reported, so
       tb_fwd link_down does not cover the flush dropping newer flits.
