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
   * - Closing beats less than four beats apart behind a correction
     - mrt_lrx holds flits behind a correction for up to 9 cycles in a queue
       of 8, one per landing slot. Well-formed flits need four beats each, so
       at most three wait at once. Only closing beats left alone by repeated
       elastic buffer overflows can come closer, and a long run of them
       behind a correction would overflow the landing ring and the queue. The
       bound checkers of mrt_sfb and mrt_lrx flag it. No test produces it.
   * - Timing after floorplan only
     - make synth times mrt_top at floorplan with ideal clocks and no wire
       parasitics, where every data path meets 2,222 ps with at least 512 ps
       to spare (the corrected-CRC stage of mrt_lrx_fix included). No
       placement, clock tree or routing has been run on the whole design,
       and the figures are from the design before the link-down drain and
       progress changes.
   * - tb_rxeb checks the earlier watermarks
     - tb_rxeb checks rxeb_fill against the watermarks of the earlier buffer
       (2 at depth 4, 3 at depths 8 and 16), while the fill now counts half
       beats and a skip set passes once at 3 and 4. Of its 42 runs other than
       300 ppm at 4,096, 37 therefore fail on lines such as "skip passed once
       at fill 4" although no beat is lost, repeated or corrupted, and they
       are listed in known_failing.txt. The other five meet no skip set at
       fill 4. A copy of the testbench with the marks set to 3 and 4 passes
       every run of the list except the four 300 ppm runs at 4,096 (row
       below), and 22 more runs at depth 4 (8 lanes at 300 ppm and skip
       intervals 1,024 and 3,333, receive and core resets, pauses, the corner
       and gap modes, 0 ppm at five phases, 200 and 240 ppm at 4,096).
   * - Elastic buffer crossing timing checked on one unit only
     - The bounds of syn/constraints.sdc on the write pointer path (300 ps)
       and the storage to read register paths (900 ps) were read by OpenSTA
       on a plain Yosys synthesis of mrt_rxeb (ABC with a
       buffer load model, no sizing or placement). At EB_DEPTH 4 the pointer
       path takes 111 ps and the worst storage path 809 ps, from the head tag
       through the deletion select of all 512 data bits, with 63 ps to spare.
       At EB_DEPTH 16 the pointer path takes 120 ps and the same storage path
       misses by 2 ps (879 ps against 876 ps after setup). Taking the skip
       decision from registered head and next tags a cycle early would take
       the tag off this path. Neither make synth nor make pnr has run with
       the new constraints. The false paths of the other crossings
       match cells by name (sync_first, cdc_src_data_q) and asynchronous
       reset pins by RESET*, which suits the ASAP7 flops only.
   * - Lower bound of the elastic buffer pointer delay
     - The fill reads the age less a pointer delay of at least 0, which
       holds only while the clock-to-output and wire delay of the gray write
       pointer exceed the hold time of the first synchronizer stage. The
       crossing has no hold check in the constraints, so this rests on the
       ASAP7 flop figures alone. The testbench synchronizer model breaks it
       by up to 20 ps on purpose, and mrt_rxeb_chk lowers the half-period
       age limit by the model's window (0.009 cycle) to match. Without that
       allowance tb_rxeb d8_past_ppmm1500 stops on a read 0.498 cycle after
       its write.
   * - Fill check after a write gap
     - mrt_rxeb_chk compares the fill with the age of the head beat on every
       read. After a gap in the write stream the fill is lower than the age
       gives, so the lower side of that check is skipped for a head beat
       written before the write that follows a gap. The upper side and the
       age window are still checked.
   * - Scope of the mrt_rxeb proof
     - make formal checks mrt_rxeb as a bounded proof of depth 80 (40 core
       cycles) at depths 4 and 8. A formal step is half a clock period, so
       the clock edges coincide or lie half a period apart, and a
       synchronizer samples the old pointer at a coincident edge instead of
       resolving at random. The harness has one reset at the start and keeps
       the read side enabled, so resets, pauses and the flags themselves are
       covered only in simulation.
   * - Gaps in the write stream
     - The read side counts on a beat in every write cycle once the port is
       active, as mrt_rxln delivers them. A missing beat makes every later
       beat one beat younger at its read, a step of drift that the next skip
       set must take back. At depth 4 and 16 lanes one gap at the low edge of
       the band, with the drift still running down, can reach the underflow
       mark. tb_rxeb gap runs (one empty beat time ahead of some
       skip sets, 0 ppm) pass at every depth with the marks of the
       specification.
   * - Credit check at a link down (testbench, fixed)
     - The credit check of the tb_fwd reference model counted the entries that
       the retimer gives back at a link down only when the neighbor of the
       downed hop cleared on TRN_DOWN. The retimer returns them to the pool at
       its own link down, as the interface specification asks (Link down), and
       neighbor B can see the new grants about 570 ns before neighbor A clears.
       A hop that went down while the other hop's stacks held their whole share
       toward it therefore showed up as an over-grant on the other hop, as in
       the depth-4 runs that follow. With the plusargs of retrain_rx_reset_eb4 on a
       build with NUM_STACKS 1, SFB_DEPTH 16, RPLY_DEPTH 32 and EB_DEPTH 4, the
       retimer took hop A down at 214,981 ns and the check reported stack 0 of
       port B granted 12 with none acknowledged (limit 10).
       retrain_rx_reset_eb4 itself reported 66 entries held at SFB_DEPTH 64.
       The same plusargs at EB_DEPTH 8 with the small buffer pass with at most
       10 held. mrt_sfb_chk did not fire and the model saw no payload, order or
       duplicate error. tb_fwd now watches the link-down pulse of each port,
       and the model counts the entries as freed from that cycle, and
       retrain_rx_reset_eb4 passes with the redesigned elastic buffer. The
       check still
       takes every credit granted before a link down as freed, so right after a
       link down it misses an over-grant smaller than the credits the other hop
       held at that moment. link_down, link_down_busy and link_down_arrivals
       pass with the change.
   * - 300 ppm at a skip interval of 4,096
     - At 300 ppm the age of the head drifts by 1.23 beats between skip sets
       4,100 beats apart, and a skip set moves it by one beat. The testbench
       adds a second skip set to one interval in eight, which is still short,
       so the fill runs away at any depth. The specification allows 219 ppm
       at 4,096. tb_rxeb d8_ppmp300_int4096, d8_ppmm300_int4096,
       d16_ppmp300_int4096 and d16_ppmm300_int4096 therefore expect the
       overflow flag (+300 ppm) or the underflow flag (-300 ppm) and pass,
       and d8_ppm*240_int4096 and d16_ppm*240_int4096 pass without a flag.
   * - Unbounded proof of mrt_sfb
     - make formal checks mrt_sfb (SFB_DEPTH 16, NUM_STACKS 2) as a bounded
       proof of depth 12 only. An unbounded pdr run did not decide within 7
       minutes. A k-induction at depth 10 fails on the entry count
       assertions, because the contents of the free list and the stack
       queues need invariants that are not written yet. mrt_rply is proved
       by k-induction at depth 6, at RPLY_DEPTH 3 with 8-bit and at
       RPLY_DEPTH 5 with 3-bit sequence numbers.
   * - Scope of the mrt_lrx and mrt_rply proofs
     - The mrt_lrx harness ties off the correction inputs, so the queue of
       flits behind a correction is not covered by the proof. It takes the
       framing, RS and CRC result of each flit from the unit itself and
       checks only what follows from it. Its sfb is a stub. The ACK bound
       (tasks ack8 and ack3) therefore rests on the stub writing every kept
       flit within 5 cycles, and what it proves of mrt_lrx itself is that
       the ACK names a flit in the cycle after its write. The sfb copy time
       is not proved. mrt_lrx_chk checks the 6-cycle bound in simulation only
       for a flit that finds no copy waiting, so flits behind a correction
       have no ACK bound in any check. The mrt_rply bound of RPLY_DEPTH + 1
       cycles from an ACK to the last free is proved at RPLY_DEPTH 3 and 5
       only. The cover3 task reaches a last free RPLY_DEPTH - 1 cycles after
       its ACK, not the bound itself, which needs a ring full of
       unacknowledged flits that 3-bit numbers do not allow.
   * - Coverage target
     - make coverage does not exist yet, so line, branch and cover point
       figures are not measured.
   * - CI run time
     - The ten-minute aim is not met. .ci/run on a clean clone took 16 min
       37 s on 8 cores with nothing else running. make test with JOBS=8 took 926 s and
       5,330 CPU-s for 321 runs in 37 builds, with a load average of 9.5 to
       10 from other jobs, and its CPU time alone fills 8 cores for 11
       minutes. make lint took 60 s, make elab 35 s and make mutants 287 s in
       an earlier run under a load average of 12 to 14. Most of the build time
       goes to the tb_fwd builds (about 405 CPU-s each, five of them). Each
       tb_fwd test group runs from its own initial block, so Verilator makes
       one coroutine per group, and that code is compiled without
       optimization. The low-power group is still one 14 MB file.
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
       range_skip256, range_skip4096 and range_eb4 pass.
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
     - By the retrain rule every ACK that frees a flit, and every committed
       flit while nothing waits for acknowledgment toward the hop, is progress
       and clears the ERR_LIMIT count. A lane whose errors
       are corrected, or that still lets most flits through, therefore never
       retrains the hop onto a spare, and the hop keeps running with
       corrections, NAKs and replays. Software sees such a lane in CORRECTED
       and in its lane counter. tb_fwd marginal_lane checks both sides. At
       1e-3 per bit on lane 6 of hop B every flit is corrected, the lane
       counter matches the symbols the testbench decoder corrected (108) and
       the hop does not retrain. At 0.3 per bit every codeword gets three or
       more symbol errors, the count reaches ERR_LIMIT and the lane test, run
       at 2e-3, leaves the lane out.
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
     - tb_refmodel allows a flit toward a downed hop to be lost if it was
       sent before the neighbor of that hop cleared its state, which happens
       when TRN_DOWN arrives, some hundred cycles after the retimer's flush.
       A test can narrow this to the retimer's own link down, and
       link_down_arrivals does, taking the moment from irq with only the
       link-down bit of port B enabled. tb_fwd link_down and link_down_busy
       keep the wide window, so a flit that lands and is dropped during the
       flush is not reported there.
