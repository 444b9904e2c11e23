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
   * - Forwarding latency at 8 lanes
     - The specification's latency limits hold at both widths, as the
       design review (LS-2) asks. The 8-lane
       latency runs of tb_fwd (make test) now meet them at every slot phase,
       with no margin at the largest skew. Clean flits took 25 to 32 cycles
       before the 8-lane work. mrt_rxln now writes a beat into the elastic
       buffer in the word time of its second word, mrt_ftx puts the first
       word of a beat on the wire one cycle after it takes the beat and
       leaves idle only in the read phase of the sfb, and mrt_txs starts no
       NOP while a landing flit at E holds the port. The table gives the
       worst latency of clean flits in cycles at slot phases 0, 1, 2 and 3.

       ========================== ============ ============
       tb_fwd run                 Port A       Port B
       ========================== ============ ============
       land_phase_width8_skew0    23 23 23 23  23 23 23 23
       land_phase_width8_skew_max 24 24 24 24  24 24 24 24
       latency_eb4_width8         24 24 24 24  23 23 23 23
       latency_eb16_width8        23 23 23 23  24 24 24 24
       fix_latency_width8         22 22 22 22  22 23 23 23
       ========================== ============ ============

       Flits meeting a skip set take at most 24 cycles in these runs (limit
       28), and corrected flits and the flits behind them at most 33 in
       fix_latency_width8 (limit 36). At the largest skew 16 of 1,490 clean
       flits take exactly 24. The read phase of the sfb still decides one
       cycle. Removing it needs a landing read in the decision cycle, with
       the lookup and the patch record bypassed on the landing read path,
       and was not tried (architecture, budget at 8 lanes). mrt_ftx takes
       its phase only on the way out of idle. Every retrain of mrt_trn
       passes through DETECT with the transmit mode off, so a hop that
       degrades from 16 to 8 lanes starts in the read phase as well.
       mrt_top_chk a_ftx_take_even_a and a_ftx_take_even_b check that 8-lane
       beats are taken in the even cycles of the RAM phase, and they passed
       tb_fwd degrade8. No run times the latency of flits after a degrade.
   * - Replay bound at the ports
     - tb_fwd replay_phase and replay_phase_width8 walk NAKs from both
       neighbors over every cycle of the transmit slot while the retimer sends
       payload, and time each replay from the NAK word to the replayed flit.
       Every second round aims the drops at the retimer's next skip set of the
       interval, which the testbench predicts from the flit beats it counts on
       x_tx_data, so that the NAK word arrives just ahead of it. Half to two
       thirds of the aimed drops meet that skip set. The stimulus rule asks,
       at each cycle of the slot and over both ports, for two NAKs with a skip
       set of any kind ahead of the replay and two with a skip set of an
       expired interval. Both runs meet it in the minimum of 200 rounds, and
       replay_phase_width8 takes about 80 CPU-s. At 16 lanes the worst replay
       is 22 cycles at both ports against the specification's 26. At 8 lanes
       it is 27 cycles at port A and 26 at port B against 32. A skip set of an
       expired SKIP_INTERVAL falls between the NAK word and the replayed flit
       in 12 to 25 NAKs per slot cycle and port at 16 lanes (worst 22 cycles)
       and in 4 to 11 at 8 lanes (worst 27 cycles). Such a skip set is told
       from those the retimer sends while it reads the first replayed flit
       only by the testbench's count of flit beats, and that split rests on
       the count, not on anything the ports show.
   * - Detailed route of mrt_sfb
     - mrt_sfb (68,004 cells with its 8 macros) stops at global route, as
       syn/pnr_blocks.txt sets it, so make pnr of every unit fails on it.
       Its best figures are those of global route at 40 % utilization, with
       parasitics estimated from the route and the timing repair aimed at a
       setup margin of 30 ps: +29 ps of setup and +35 ps of hold slack
       (README, Place and route). At a margin of 0 the landing read path
       (next row) missed setup by 6 ps, with a total of -6 ps. The path has
       no measured wire delay until the unit is routed and extracted.

       Four detailed routes were tried, and each was killed for memory at
       24 GB in its first pass. Two ran at 40 % utilization, one with 6
       threads (22.2 GB at 20 % of the pass) and one with 3. One ran at 25 %
       utilization and a density of 0.30 with 6 threads (15.2 GB at 10 %),
       and one at 40 % with every routing cell split in four before the
       route (14.4 GB at 10 %). In each the memory grew with the progress of
       the pass, and neither the thread count, the die size nor the routing
       cells brought it under the machine's 24 GB. A run at 20 %
       utilization failed global route with congestion. No reduced size is
       laid out, because no parameter takes the landing storage (about
       45,000 cells) out.
   * - Timing of the landing read path
     - The worst path of make synth timed against the clk period runs from
       the mrt_trn active flag through the mrt_txs round robin, the read
       entry, the landing lookup, the beat-pair select and its patch to the
       write data of a store-and-forward RAM (README, Synthesis). The
       select output goes to the RAM write data only in even cycles and to
       the landing read word only in odd ones. In the mrt_sfb layout the
       unit part of this path, from the read entry input (txs_rd_entry, 667
       ps after the edge) to the RAM write data, is the worst path of the
       unit and sets its slack (previous row). The buffers that spread the
       slot select over the 1,024 bits take about 280 ps of the 1,455 ps the
       path is given. No timing exception is set on the select.
   * - Paths between units timed against budgets
     - A unit layout times its ports against input and output delays of
       30 % of the period, so a path from one unit to another is never timed
       as one path after placement. In the floorplan timing of the whole
       design, the worst path against the clk period crosses mrt_trn,
       mrt_txs and mrt_sfb (row on the timing of the landing read path).
   * - Elastic buffer crossing timing checked on one unit only
     - The bounds of syn/constraints.sdc on the write pointer path (300 ps)
       and the storage to read register paths (900 ps) were read by OpenSTA
       on a plain Yosys synthesis of mrt_rxeb alone (synth -flatten,
       dfflibmap and abc -D 2222 with a BUFx2 driver and a 3.9 fF load on
       the ASAP7 RVT cells at the slow corner, no sizing or placement). The
       worst storage path used to run from the head's skip tag through the
       deletion select of all 512 data bits. The deletion now takes that tag
       from flops loaded a cycle ahead, so the select into the read data
       register is controlled from flops alone, and the worst storage path
       is the head's tag through the insertion into the read pointer. The
       table gives the data arrival on each path before and after that change,
       with the slack after setup.

       ======== ================== ================== ==================
       EB_DEPTH Before (read data) After (read data)  After (worst path)
       ======== ================== ================== ==================
       4        620 ps (+272 ps)   191 ps (+690 ps)   445 ps (+420 ps)
       8        719 ps (+172 ps)   250 ps (+642 ps)   505 ps (+361 ps)
       16       906 ps (-30 ps)    312 ps (+579 ps)   562 ps (+302 ps)
       ======== ================== ================== ==================

       The pointer path takes 120 to 130 ps at every depth, with either
       design. An earlier synthesis of the same kind with the tag in the
       select gave 809 ps at EB_DEPTH 4 and 879 ps at 16 on the deletion
       path, against 876 ps left after setup. make synth at the default
       EB_DEPTH of 8 timed the storage path at 751 ps after floorplan,
       without wires, with the tag in the select. make pnr routes mrt_rxeb
       at EB_DEPTH 8 with no negative setup slack on either clock after
       extraction (README, Place and route), and the bounded paths are
       setup paths there, so both bounds are met. The false paths of the
       other crossings match cells by name (sync_first, cdc_src_data_q) and
       asynchronous reset pins by RESET*, which suits the ASAP7 flops only.
       A deletion right after a deletion, where the early tag is picked by a
       step of 2, needs two skip sets in a row at a fill of 7 or more. Only
       tb_rxeb d16_ppmp300_int4096 and d16_past_ppmp1500 reach it, and the
       mrt_rxeb proof does not. A copy with the step ignored in that pick
       fails at 8 lanes in many runs and at 16 lanes only in those two.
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
       cycles). A formal step is half a clock period, so the clock edges
       coincide or lie half a period apart, and a synchronizer samples the old
       pointer at a coincident edge instead of resolving at random. The tasks
       without pauses, at depths 4 and 8, have one reset at the start and keep
       the read side enabled. The pause tasks let reading stop and start and
       the writer stop and restart, but only at depth 4 and without drift,
       because with drift they took far more CPU than a task may use. Skip
       decisions therefore never meet a pause in the proof (a trial cover run
       of the pause harness reached no deletion, insertion or read at a fill
       of 2 or 5 to depth 80), and at most about 18 cycles of reading after a
       wake fit in the depth. The writer stops only while reading is stopped,
       and a pause lasts at least 12 cycles from the last write. A writer that
       stops while reading is enabled is left out, since the underflow it
       causes is covered only in simulation, as are resets and the flags
       themselves.
   * - Receive reset alone not in the mrt_rxeb proof
     - The mrt_rxeb harness ties rx_rst_n to rst_n, so the proof never sees
       a receive reset alone, in which the read side runs on for two or
       three clk edges after the write side is cleared. That case is covered
       by simulation only: the edge and clear-by assertions of
       mrt_rxeb_chk and mrt_rxln_chk in the tb_rxeb rxreset_edge runs, tb_lane
       rxreset runs and the tb_fwd receive reset runs. A trial with a
       three-stage synchronizer (not kept) showed the spurious underflow and
       overflow flags that a_no_error_on_write_reset checks for, so one more
       stage there would be a fault.
   * - Gaps in the write stream
     - The read side counts on a beat in every write cycle once the port is
       active, as mrt_rxln delivers them. A missing beat makes every later
       beat one beat younger at its read, a step of drift that the next skip
       set must take back. At depth 4 and 16 lanes one gap at the low edge of
       the band, with the drift still running down, can reach the underflow
       mark. tb_rxeb gap runs (one empty beat time ahead of some
       skip sets, 0 ppm) pass at every depth with the marks of the
       specification.
   * - Credit check at a link down (testbench)
     - The credit check of the tb_fwd reference model counts, per receiving
       port and stack, the credits the neighbor holds unused plus the entries
       its flits occupy in the retimer, against 4 + POOL_CAP and SFB_DEPTH.
       It knows each flit by source, stack and index, and takes an entry as
       released when the far neighbor acknowledges that flit or a later one
       of its stack, since a stack leaves the buffer in order. At a link down
       the retimer gives back the entries of exactly the flits it committed
       from the other neighbor before that cycle (interface specification,
       Link down). The model learns how many when the first flit committed
       after the link down reaches the far neighbor on the new link, and
       checks the grants made in between at that point. A flit that reaches
       the far neighbor before it clears, or within 1 us of the link down, is
       taken as one sent before. If no such flit
       comes, the window closes at the end of the run with every flit sent
       before the link down taken as given back. tb_link_self selfcheck
       grants one credit over the limit right after a link down. The check
       catches it, and the earlier check, which took every credit granted
       before a link down as freed, did not. Two allowances remain, both in
       the retimer's favor. An acknowledgment counts when the neighbor sends
       it, not when the retimer receives it. After a neighbor's own link is
       cleared, flits of its old link still in the retimer are not counted
       against the new grants. In link_down, link_down_busy and
       link_down_arrivals hop B goes down once, every stack of port A
       settles by a later commit, and port A has at most 28 entries of a
       stack granted or occupied (its limit, in link_down and
       link_down_busy) and 64 in total. These runs and flow, reset,
       lp_reset, retrain_ctrl, retrain_detect, retrain_err_limit,
       retrain_idle_limit, retrain_rx_reset_a, retrain_rx_reset_b,
       range_low, random_small and random_stacks2 pass with the change. A
       run that ends at the watchdog stops before its open windows are
       checked.
   * - Proof of mrt_sfb
     - make formal checks mrt_sfb only as a bounded proof, at SFB_DEPTH 10 and
       NUM_STACKS 2 (a shared pool of 2). Tasks bmc and cover land no beats,
       so flits can be kept every cycle, to depth 14. Their cover task shows
       that this depth reaches a full buffer (step 13), a stack at its
       reserve and cap with the pool exhausted (step 12) and a flush drain
       (step 5). Task ct lands beats, four per flit, and runs the
       cut-through streams to depth 20, about five flits, so the ring of 8
       landing slots never wraps there. Its harness delivers flit beats in
       index order, so framing errors and early closing beats are left to
       tb_sfb and the tb_fwd frame runs, and it stands in for mrt_txs with
       the boundary rules listed in the test plan, not with mrt_txs itself.
       The harness holds a shadow of every entry and of each stack
       queue, with the free ring, linked list, owner, head and tail
       invariants a k-induction needs, but a one-step induction over them
       ran 40 minutes at SFB_DEPTH 10 (and over 10 minutes at 16) on the
       loaded machine without a result, and an abc pdr run did not converge
       either. Credit conservation per stack is therefore not proved for
       every depth, and the default SFB_DEPTH of 64 is only covered by the
       bound checker in simulation. mrt_rply is proved by k-induction at
       depth 6, at RPLY_DEPTH 3 with 8-bit and at RPLY_DEPTH 5 with 3-bit
       sequence numbers.
   * - Held flit rejoined ahead of an earlier flit of its stack (fixed)
     - RTL fault, found by make formal mrt_sfb ct_order and now fixed.
       mrt_sfb held every kept flit of a live stream out of its queue,
       under the stack of its decision, and a nullified copy put it at the
       head of that queue. mrt_txs only keeps the queue of the stack in the
       streamed header empty and ignores queues without downstream credit,
       so when a correction changed the stack field, or the stream was
       broken, the flit could pass an earlier flit of its stack. In the
       counterexample flit A of stack 1 waits in its queue, flit B is
       streamed with stack 0 in its header, and a correction makes B a
       stack 1 flit, which went out ahead of A. mrt_sfb now holds a flit
       only when its decision is clean (no correction, stack of the
       streamed header, stream not broken) and queues every other kept flit
       at the tail at its commit. ct_order passes, bounded at depth 14, and
       ct (depth 20) checks that a hold comes only for a clean decision.
       tb_sfb ct_restack_d64s4_s35 and ct_restack_d16s2_s36 reach the case
       (6 and 9 stream flits moved by a correction to a stack with a flit
       waiting) and check the order of each stack against their model.
       Both runs and ct fail on the RTL before the fix. mrt_sfb_chk
       a_ct_hold_clean and a_ct_rejoin_in_order check the same rules in
       every simulation run. No tb_fwd run reaches the case with the real
       mrt_lrx and mrt_txs, which would need a stack field corrected in a
       streamed flit while the new stack has flits waiting. The hold now
       also takes the correction flag, a 2-bit stack compare and the broken
       flag, all on the commit path into the queues and none on the landing
       read path. make synth and the make pnr row of mrt_sfb in the README
       are of the RTL with the fix.
   * - 300 ppm past the specified offset
     - At 300 ppm the age of the head drifts by a beat or more between skip
       sets at skip intervals of 3,333 and 4,096 (1.23 beats at 4,096), and
       a skip set moves it by one beat, so the fill runs away at any depth.
       The specification allows 270 ppm at 3,333 and 219 ppm at 4,096.
       tb_rxeb therefore lets its 300 ppm runs at 3,333 flag, expects flags
       from its 300 ppm runs at 4,096, and checks in both that every wrong
       beat comes with a flag, as it does in the 240 ppm runs at 4,096.
       The runs at 265 ppm at 3,333 and 215 ppm at 4,096 must not flag.
   * - Scope of the mrt_lrx and mrt_rply proofs
     - The mrt_lrx harness never sends a too-early closing beat, and states
       that the framing event registers stay idle, so the framing event and
       its NAK order are checked only in simulation (tb_lrx early runs,
       mrt_lrx_chk a_close_spacing and a_nak_once). The harness also cuts the CRC of the flit and the correction check
       mrt_lrx_fix. Their results are free, except that the harness gives
       mrt_lrx_fix its port timing (result one cycle after fdec_fix_valid,
       header patched at the named byte positions), so the correction
       arithmetic is not part of the proof and rests on tb_lrx. Its sfb is a
       stub. The ACK bounds (tasks ack8 and ack3) rest on the stub writing no
       later than the sfb copy engine, 5 cycles after the decision or 4
       after the previous write. That copy time is not proved. mrt_lrx_chk
       checks the 17-cycle bound from the closing beat in every run, except
       for a copy backlog that the sfb (or the tb_lrx stub) wrote slower
       than that rate. A run of flits dropped between two kept ones can slow
       the real copy engine by a cycle per dropped flit, which exempts that
       backlog too. The sequence covers of mrt_lrx (task cover_seq) run
       with no flit fixable, so they show the NAK, the wrap of E, the
       duplicate and the gap only among clean and bad flits, while the
       proofs have corrections live. The mrt_rply bound of RPLY_DEPTH + 1
       cycles from an ACK to the last free is proved at RPLY_DEPTH 3 and 5
       only. Its cover3 task reaches a last free RPLY_DEPTH - 1 cycles after
       its ACK, not the bound itself, which needs a ring full of
       unacknowledged flits that 3-bit numbers do not allow.
   * - Proof run times
     - make formal has been run whole once, with FORMAL_JOBS=4 on a machine
       shared with other jobs at a load average of 13 to 25 on 8 cores. It
       passed all 20 tasks in 17 minutes of wall time and 1,628 s of process
       time. It has not been run alone on the machine, nor on 2 cores, so the
       CI wall time is an estimate. With a core per task the longest chain is
       mrt_lrx cover_ack at about 380 s of process time, which should bring
       the target well under 15 minutes on 8 cores, and the process time
       divided by two (about 14 minutes) on 2 cores. Under the load above
       cover_ack took 824 s of wall time against the FORMAL_LIMIT of 900 s,
       so a much heavier load can still cut it.
   * - Sequence gap after a retrain in tb_fwd link_down_busy
     - The sequence gap (0x03) that took the place of the no-progress record
       is logged by port B right after the first retrain of hop B, when
       neighbor B, having lost its flits in flight to the retrain, sends
       NOPs naming its next new flit (34 past E) from its SDS until its own
       receiver is active and it starts the replay. The specification makes
       such a NOP a gap, so the test now clears the log once the last
       retrain before the link down has settled, and the run passes with
       the seed of its name.
   * - Mutant table
     - make mutants is part of CI. Each row of dv/tests/mutants.tsv names the
       one run that kills it, and the unmutated result of that run comes
       from make test. M011 and M018 left the table when their lines went
       away, and M002 and M006 (M006 was waived as equivalent) with the
       bypass of mrt_sfb. M031 (control,
       mrt_sfb_land.v) and M032 (datapath, mrt_lrx_fix.v) were drawn from
       the correction-path files, and M033 (control) and M034 (datapath)
       from the rebuilt landing storage, with the --files option of
       scripts/mutants.py. Each was first run against its whole unit run
       list (scripts/mutants.py run). M031 failed all 25 tb_sfb runs on the
       landing overflow assertion, M032 the four corrected runs of tb_lrx,
       and M033 and M034 all 29 tb_sfb runs, so no new test was needed, and
       their test column names one of those runs. The table holds 45 rows.
       M037 and M046 are waived as equivalent, which uses both waivers
       allowed, and the other 43 were killed by the run they name when they
       were last run (rows below). M047 was added by hand with the fix of
       the NAK in the cycle that loads beat 3 of a cut-through flit, and
       drops that cycle's NAK, timeout and replay start from the verdict.
       tb_txs itself accepts a good copy after such a NAK, so only
       a_ct_event_spoils of mrt_txs_chk kills it (in ct16).
       M048 and M049 were drawn from the lines of the cut-through start
       that take the other port's width (scripts/mutants.py draw 2 --seed 7
       --since e3f6b57 on mrt_txs.v), and tb_txs ct_clean16 and ct_clean8to16
       kill them.
   * - Mutant rows of the NOP hold and the transmit start phase
     - M035 to M040 were drawn two per file from
       the lines of mrt_txs.v, mrt_lrx.v and mrt_ftx.v that changed since
       commit 571b776, with the --since option of scripts/mutants.py, and
       M041 (ACK news of mrt_txs) and M042 (sequence number compare of the
       hold in mrt_lrx) were added by hand because the draw missed them.
       Each row was first run against its whole unit run list. M036, M040
       and M042 were killed by the runs as they were. M038 (the s2 term of
       the hold) survived all tb_lrx runs, because a_hold_ends_at_decision
       accepted any beat read or verdict as the end of a hold, and the
       verdict of the flit itself comes in the very cycle the fault opens a
       one-cycle gap. That check has since been replaced by the per-flit
       hold checks of mrt_lrx_chk (test plan, Landing hold and transmit
       start phase), whose a_hold_until_decision fails M038 in tb_lrx
       default and corrected. M035 (no NOP owed after a drop) and M041
       (news flag inverted) survived all tb_txs runs, since the short
       holds of those runs always left a cycle for a NOP and the credit
       counts gave news nearly every cycle. The new run hold_drops8 (20-cycle holds back to back at 8
       lanes, 90 % dropped, credit counts held with +credit_step_pct=0)
       fails both on a_hold_ack_news and M036 on a_hold_no_nop. The
       six rows took 42 CPU-s in scripts/mutants.py run with their three
       unmutated runs and a warm object cache.
   * - Mutant rows M037 and M039
     - M037 and M039 survived every run of their unit when they were drawn
       and were first left out of the table as equivalent. A row leaves the
       table only when its line is gone or it does not build, so both are
       back in their places. We repeated the three recorded draws on the
       tree they were drawn from (2ac0ec3). They gave M035, M036, M038 and
       M040 exactly as in the table, and M037 and M039 as they now stand.
       Both lines are still in the RTL, at mrt_lrx.v line 851 and mrt_ftx.v
       line 199. On the present RTL M037 survived all 42 tb_lrx runs and
       M039 all 15 tb_lane runs of that time.
       M037 drops the s1 branch of the stack select of the hold, so a flit
       held at s1 gives the stack of lrx_hdr_held instead of lrx_hdr_s1.
       That branch is taken only in the cycle after a closing beat, and
       lrx_hdr_s1 was loaded from lrx_hdr_held at that beat. lrx_hdr_held
       loads only at a beat 0, so the two are still equal. The proof
       dv/formal/mrt_lrx_m037.sby shows the row's select equal to the
       unit's in every reachable state, with every input of mrt_lrx free
       (and the CRC and correction checks cut, which only adds behaviours).
       M037 is waived in dv/tests/mutants_waived.txt, the second of the two
       waivers allowed.
       M039 lets mrt_ftx leave idle for data mode in an even cycle of the
       RAM phase. mrt_trn always sends training sets before data, so no
       run of mrt_top reaches that branch. The port of mrt_ftx does allow a
       change from 0 straight to 2, though, and the architecture makes that
       start fall in an odd cycle like any other. The new tb_lane runs
       from_idle (16 lanes) and from_idle8 (8 lanes) train the receiver,
       stop the training sets and then start the SDS from idle, with the
       mode change in even and odd cycles in turn over four link-ups.
       tb_lane now checks in every run that each start out of idle reaches
       the wire in cycles of one parity, and that each 8-lane beat is taken
       in cycles of one parity. M039 fails both runs, from_idle on the
       start parity and from_idle8 on both checks, so it is killed and not
       waived, and its test column names from_idle. All 17 tb_lane runs
       pass on the unmutated RTL.
       The rows of mrt_lrx and mrt_ftx (M010, M015, M017, M024, M032, M037,
       M038, M039, M040 and M042) were then run with scripts/mutants.py run
       at 2 jobs, against unmutated tb_lrx and tb_lane runs from just
       before. The nine that are not waived were killed in 50 s of wall
       time, and M037, named on its own, survived all 42 tb_lrx runs. The
       mrt_rxln rows M019 and M028, which name tb_lane runs as well, were
       killed again after the tb_lane change. The rows of the other units
       were not run again here.
   * - Mutant rows of the cut-through mode
     - M043 to M046 were drawn with one draw of
       scripts/mutants.py (seed 20261223) from the lines of the mrt_txs,
       mrt_sfb, mrt_lrx, mrt_csr and mrt_trn files that changed since
       30716e6, and the table was committed before any of them ran. Each row
       names one run, and the unmutated runs came from scripts/run_tests.sh
       just before. M043 (a stream of mrt_sfb closed after beat 1) and M044
       (the tail of a stack queue not moved on a push) fail tb_sfb
       ct_d64s4_s30, on missing stream beats and on a_pop_queued. M045 stops
       a cut-through copy only at a clear, so after a retrain the copy stays
       in its send state and the port never chooses a flit again. It
       survived ct_faults16, whose retrains never fell on a copy. The new run
       tb_txs ct_retrain16 retrains during copies and fails the row when the
       traffic does not drain, and ct_retrain8 does the same at 8 lanes (not
       run against the row). On the unmutated RTL they pass with 203 and 232
       retrains during a copy, and all 49 tb_txs runs pass with the changed
       testbench. M046 sets txs_ct_sent_q to all ones instead of zeros when a
       stream enters and survived ct16. It is equivalent. The register is
       read only for the pass verdict, which counts only at a copy's last
       beat, and for the CRC beats, which take it only for a beat already
       loaded, and a copy reaches its last beat only after its beats 0 to 2
       were loaded since its stream entered. dv/formal/mrt_txs_m046.sby
       proves this with every input of mrt_txs free, so M046 stays in the
       table and is waived in dv/tests/mutants_waived.txt, the first of the
       two waivers allowed. M043 to M046 and the 17 other rows of mrt_txs,
       mrt_rply and mrt_sfb were run with scripts/mutants.py run after the
       tb_txs change, against unmutated tb_txs and tb_sfb runs from just
       before, and all but the waived row were killed. The rows of the other
       units were not run again here.
   * - Stack of a hold with two queued flits at E
     - Found by reading mrt_lrx, and fixed. The queue term of the hold took the
       stack of the lowest pending slot that held, not of the oldest entry.
       Once the pending queue had wrapped with two entries at E by their
       headers as received, lrx_hold_stack named the younger one, and mrt_txs
       would have weighed the downstream credit of the wrong stack until the
       older flit was decided. mrt_lrx now takes the lowest holding slot at or
       above the head slot, and the lowest holding slot only when there is
       none. tb_lrx hold_wrap reaches the case. Seq 7 on stack 0 waits for its
       correction in the last slot, and seq 8 on stack 1, received as seq 7,
       lands in slot 0. Before the fix the hold named stack 1 for three cycles
       and the run failed a_hold_until_decision when seq 7 was kept. It did not
       fail a_hold_stack, because the checker lets the hold pass over a flit
       from its verdict on and fails only if that flit is then kept. The runs
       corrected_back_to_back, early_random, nullified_back_to_back and
       nullified_outages reach two queued flits at E across the wrap as well,
       but passed before the fix, since none kept a flit that the hold had
       passed over. The timing of the fix is open. The pick adds a 2:1 select
       on the path from sfb_credit_ok to lrx_hold_stack. make pnr routes
       mrt_lrx of the present RTL with no negative slack (README, Place and
       route). The release RTL has the old pick. There a hold can stand for
       the younger flit's stack, which changes only which downstream credit
       mrt_txs weighs before it holds NOPs back, so it costs latency at most
       and never order or delivery.
   * - Top-level parameter range
     - lint and elab cover every end of the ranges (NUM_STACKS 1 and 4,
       SFB_DEPTH 16 and 64, RPLY_DEPTH 32 and 128, EB_DEPTH 4 and 16) at
       mrt_top and at the units. tb_fwd range_low (NUM_STACKS 1, SFB_DEPTH
       16, RPLY_DEPTH 32), range_high (RPLY_DEPTH 128, EB_DEPTH 16),
       range_skip256, range_skip4096 and range_eb4 pass.
   * - Counterexamples of the models as directed tests
     - Each case of the protocol models has a directed test (Protocol
       models, Counterexamples as directed tests). The ACK during a
       replay and the idle-hop NOP run as tb_txs ack_in_replay16 and
       ack_in_replay8, tb_lrx idle_nak and tb_fwd lp_nop, and the low-power
       ones against mrt_lpc alone in tb_lpc and at the top level in tb_fwd
       lp_order_a, lp_order_b and lp_flit_at_grant, the last in a changed
       form (next row). The replay worst cases run at the unit as tb_txs
       replay_worst8, replay_worst8_odd, replay_worst8_read, replay_worst16
       and replay_worst16_busy, which place NAKs at every cycle offset
       against a flit on the wire and against the skip sets of a read. All
       hold the 12-cycle bound. The transmit pipeline model has the timing
       of mrt_txs, mrt_rply and mrt_ftx and follows them cycle for cycle on
       the random traces of make model (run txpipe_trace). Its worst case is
       11 cycles at 8 lanes, counted to the word that completes the replayed
       flit's first beat, and 9 at 16 lanes (run txpipe). The tb_txs runs
       with a flit on the wire reach both, replay_worst16_busy at 16 lanes
       and replay_worst8 and replay_worst8_odd at 8 lanes in the two phases
       of the ready cycles. At the ports the bound is walked over every
       cycle of the transmit slot by tb_fwd replay_phase and
       replay_phase_width8 (row on the replay bound at the ports).
   * - Transmit same-cycle rules checked in part
     - The specification lets an ACK at a replay read of its flit send the
       flit once more, lets a flit whose first beat mrt_ftx has taken finish
       ahead of the replay, and lets the first replay read wait up to 4
       cycles for the read port. The architecture gives the reasons. tb_txs
       ack_at_read16 and ack_at_read8 check the first rule. The other two
       have no check of their own and are held only through the replay
       limits of tb_txs and mrt_txs_chk and the replay bound at the ports.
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
   * - Free inside a read window not reached with mrt_sfb
     - An ACK that meets a replay read of its flit frees the entry in the
       cycle the sfb reads the flit's last beat pair, and the entry can be
       allocated again from the next cycle. tb_txs ack_at_read16 and
       ack_at_read8 reach this against an sfb stub that reuses the entry at
       the earliest cycle, and check that it is not allocated sooner. No
       testbench with the real mrt_sfb reaches it. The cover task of make
       formal mrt_sfb reaches it with the real mrt_sfb, and its bmc task
       shows to depth 14 that the entry is not allocated again inside the
       window. tb_sfb frees an entry
       only after its read beats are back, and in the tb_fwd and tb_top runs
       listed in the test plan the nearest free comes one cycle after the
       window, at the link-down flush of link_down_busy and
       link_down_arrivals (cp_sfb_free_near_read). mrt_sfb_chk
       a_no_alloc_during_read and a_no_copy_during_read therefore hold in
       those runs without meeting that case.
   * - Nullified flits at the top level
     - The behavioral neighbors send TRN_DETECT with NULL_OK = 1 by default
       and can send nullified flits. The tb_fwd null runs carry them through
       mrt_port and mrt_top, and read x_STATUS.NULL_OK and the NULLIFIED
       counters (see the test plan). The tb_fwd port check accepts a
       nullified flit from the retimer only toward a neighbor that sent
       NULL_OK = 1 and with its direction enabled in CT_CTRL. Two receive cases have no top-level run: a nullified flit with
       corrected symbols, and a credit or ACK outside the window carried in
       a nullified flit. Both are left to the tb_lrx nullified runs.
   * - Counting choices for nullified flits
     - Three cases are not settled by the rules the receive side was built
       from, and mrt_lrx decides them as follows. The symbols corrected in a
       nullified flit whose corrected CRC field is the exact complement
       count in CORRECTED and in the lane counters, because the CRC check
       agrees with the correction. A credit count outside the window in a
       nullified payload flit or NOP counts in PROTO_ERR and is logged with
       code 0x08, as it would be for a NOP. A nullified flit of a reserved
       type counts in NULLIFIED but not as a good flit for IDLE_LIMIT, in the
       same way as a good flit of a reserved type. tb_lrx expects these
       outcomes, so a different reading in the specification means changing
       both.
   * - Cut-through mode unfinished
     - The transmit start is in mrt_txs and mrt_sfb, CT_CTRL and the
       CT_GOOD and CT_NULL counters are in mrt_csr, and mrt_top wires AB_EN
       to port B, BA_EN to port A and each port's events to its own
       counters. In make test, the tb_fwd ct_flow runs hold every clean flit
       within 18 cycles at 16 lanes and 20 at 8 lanes at each slot phase, at
       EB_DEPTH 4, 8 and 16 and at zero and the largest skew, and
       ct_fix_latency and ct_fix_latency_width8 hold corrected flits and
       those behind them within 36 with the mode on. The README gives the
       figures of both modes by slot phase. At 8 lanes the goal has no
       margin at the largest skew (20 cycles at slot phase 2 in
       ct_flow_width8_skew_max and ct_flow_eb4_width8), and with the mode on
       corrected flits take up to 35 cycles at 8 lanes against 33 with it
       off, with their nullified copy sent first. make pnr routes mrt_txs
       with 0 DRC violations and no negative slack (README, Place and
       route).
   * - Cut-through after a busy port
     - A stream starts only at a beat 0 that lands while both flit buffers
       of the transmit port are empty and no other flit could be chosen, and
       only one flit streams at a time. Of flits that arrive back to back,
       the first can be cut through and the ones behind it go
       store-and-forward. A flit that the far receiver does not hold the
       port for (a duplicate, a flit past E or one without upstream credit)
       is never cut through, so its copy is never on the wire, and a copy
       cut off by a retrain or link down of its hop counts in neither
       CT_GOOD nor CT_NULL.
   * - Runs of the model cases that depend on a timing window
     - ct_nak_in_null, ct_nak_copy, ct_hold and ct_lp_copy reach their case
       by sweeping an offset, and ct_nak times one flit against each NAK.
       The ranges of ct_nak_copy and ct_lp_copy were set on a trial merge
       of the transmit start with CT_CTRL and its counters, where they pass
       and reach their case in 2 to 6 rounds. ct_nak takes the lead and
       range of its timed flit from the widths of the two hops, set on trial
       runs of the present RTL at all four width pairs, and adds 0 to 3
       skip sets after each payload flit, because toward a 16-lane hop fed
       from 8 lanes the NAK otherwise keeps a fixed phase against the timed
       flit. With the 16-lane NAKing hop and the timed flit from 8 lanes
       (port B of ct_nak_mixed_a8, port A of ct_nak_mixed_b8) a NAK meets
       its copy in 4 to 10 rounds of 64, the thinnest margin. The window is only
       a few cycles wide, so a change of the receive or transmit pipeline
       depth can move it out of range, and a failing reach check (no
       nullified flit, no nullified n + 1, no cancel for a copy) may then
       mean the range is wrong rather than the RTL. ct_nak, ct_nak_copy
       and ct_lp_copy print the timing of every round.

       The transmit start as built streams one flit at a time, so
       ct_nak_copy sends n + 1 a few slots after n instead of right behind
       it. Under random traffic alone a NAK met a copy too seldom at port A,
       which is why ct_nak adds the timed flit. The start never takes a
       duplicate, which the specification allows, since a port may start a
       cut-through flit but need not. The model case of a duplicate cut
       through at the low-power check therefore cannot arise at the ports,
       and ct_lp_copy uses a nullified flit from neighbor A instead, which
       like a duplicate leaves nothing in the store-and-forward buffer or
       the NAK state, so only its copy can make the check fail. Neighbor A
       sends it after its grant, because it delivers no payload.

       In ct_nak_copy a copy of n + 1 zero-filled because the replay read
       took the port counts like one nullified by the NAK, since both are
       correct. The unit form of the NAK case (model case 8) runs at the
       ports in ct_nak_copy and has no tb_txs run of its own.
       ct_ring_full runs at RPLY_DEPTH 32, because at 64 a full ring holds
       every sfb entry and neighbor A could send nothing more.
   * - Cut-through flits told by their latency
     - The ports do not show whether a good flit was cut through, so tb_fwd
       counts a good first transmission as one when it leaves under the
       cut-through goal, that is within 17 cycles at 16 lanes and 19 at 8
       lanes, and checks x_CT_GOOD against that count with bounds (test
       plan). The specification bounds a store-and-forward flit from above
       only, and such a flit can leave at the goal itself (18 cycles at 16
       lanes in ct_fix_latency, 20 at 8 lanes in fix_latency_width8 with the
       mode off), so a flit at exactly the goal only widens the upper bound.
       This holds only while the store-and-forward path stays slower than
       17 and 19 cycles, which every cut-through run checks on its own
       flits. The flits cut through at the goal itself stay out of the lower
       bound on x_CT_GOOD and out of the check that no flit leaves under the
       goal with its direction off. A cut-through flit over the goal is
       counted as store-and-forward, so outside ct_flow at low load the
       upper bound on x_CT_GOOD is only the number of first transmissions.
       With the hops at different widths, and once a neighbor clock has
       run outside the specified offset (ct_eb), the store-and-forward
       path can come within the goal, so there no flit is counted as cut
       through and x_CT_GOOD is only bounded above.
   * - Slot lock after a clean decision behind a late stream
     - mrt_txs locks the round robin while the sfb holds a flit that was
       decided clean for a cut-through stream. If that stream was still
       waiting to start, because it came behind a NOP, when it ends, the
       pick stays blocked for two cycles and a NOP can start at that flit
       boundary. This was read in the RTL and not reached in any run. No
       latency run came near its limit from it (corrected flits at most 34
       cycles against 36 with cut-through on).
   * - Cut-through from an 8-lane hop to a 16-lane hop (fixed)
     - tb_fwd ct_mixed_b8 failed. With hop B at 8 lanes and hop A at 16, on
       clean hops and at low load, port A sent a nullified copy of every
       flit it cut through (A_CT_NULL 484 for 484 first transmissions,
       A_CT_GOOD 0), and each flit then left from its queue 24 cycles after
       its arrival. mrt_txs started every copy two cycles after its beat 0
       arrived, which holds only while the flit arrives no slower than the
       port sends. A flit arriving at 8 lanes comes in at half the pace of a
       16-lane port, so its later beats were not there when they were
       loaded and went out as zeros. mrt_txs now takes the other port's
       width and starts such a copy three cycles later, lined up with its
       last beat. ct_mixed_b8 now passes with A_CT_GOOD 484 of 484 and every
       one of those flits 18 cycles from its arrival. The new ct_mixed_a8
       shows the same toward port B (513 of 513), and ct_degrade8 cut 511 of
       511 flits through good toward A once hop B was at 8 lanes. tb_txs
       ct_clean8to16 and ct8to16 cover the case at the unit.
   * - Faults in mid-flit that meet a copy
     - At 16 lanes the far port sends the first beat of a copy 14 to 16
       cycles after beat 0 of its flit was complete at the pins, when the
       last beat has already left the receive front end. A receive reset or
       elastic buffer restart cuts the flit only while its beats are in the
       front end, so it meets a started copy only when it comes just after
       beat 0 has landed. In a trial sweep over 0 to 31 cycles a receive
       reset 7 to 10 cycles after beat 0 reached the pins, and a link down
       requested 6 to 9 cycles after it, gave a nullified copy. An earlier
       fault lost the flit before its copy started, and the neighbor sent it
       again. A later one left the flit whole, and its copy went out good
       even with the reset still asserted or the hop going down while the
       copy was on the wire. We take that as correct, since the flit was
       committed and the conditions of the last beat name only events of
       the transmit hop, but Mode changes and resets in the specification
       can be read to nullify it as well. ct_rx_reset and ct_link_down sweep
       4 to 13 cycles and reached the case in 5 of 20 faults per port and in
       5 and 6 of 16. ct_eb_over_a nullified 2 copies in 200 buffer errors
       and ct_eb_under_b 1 in 42. A change of the
       receive pipeline depth can move the window out of these ranges, and
       a failing reach check may then mean the range is wrong.
   * - Cut-through under saturating traffic
     - ct_throughput_plus_long and ct_throughput_minus_long (make test-long)
       held a payload share of 100 % with CT_CTRL = 3, but cut nothing
       through (x_CT_GOOD 0 at both ports), because under saturating traffic
       a stack queue always holds a flit the round robin can pick. They show
       only that the mode being on costs no throughput. ct_ber and
       ct_ber_long alternate saturating and light traffic so that flits are
       cut through between bit errors (12,518 and 12,532 of about 50,000 per
       port in ct_ber_long).
