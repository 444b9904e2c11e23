Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. A second reading of the plan added the
cases R-1 to R-5, a review of the elastic buffer redesign the cases EB-1
to EB-5, a review of the smaller landing storage the cases LS-1 to LS-3, and
the review of the cut-through plan the cases CT-1 to CT-5. The release fixes
CT-5 ahead of the mode itself.
Each row gives the failing case, its severity, the fix now
in the design or the reason for none, and the test or run that covers it.
A test named here but not yet in the suite is marked "planned", and the
known-issues list carries the feature it waits for.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One corrected flit delays every later flit, because the stream behind
       it either waits on a fixed delay line for ever or overtakes it.
     - high
     - Flits land in flop storage at line rate. A correctable flit is patched
       there and its CRC is checked by a linear update. Commits stay in order
       and the flits behind it wait at most the correction delay.
     - tb_lrx and tb_sfb back-to-back flits behind corrections, tb_fwd
       fix_place and fix_latency (corrected flits and the flits behind them
       at most 33 cycles against 36)

   * - DR-2
     - A bypass flit finds its next slots already decided as NOPs and misses
       the 24-cycle latency limit.
     - medium
     - Unclaimed slots stay NOP candidates until three cycles before the
       wire, so a bypass flit or a replay can claim them.
     - tb_fwd latency_skew0 and latency_skew_max (every slot phase through a
       300 ppm drift)

   * - DR-3
     - The 12-cycle replay bound fails at 8 lanes and has no margin at 16.
     - medium
     - A NAK takes back chosen slots whose first beat mrt_ftx has not taken.
     - transmit pipeline model, tb_txs NAKs at random offsets at 16 and 8
       lanes, replay bound checked in every tb_fwd run; tb_fwd degrade8
       (NAKs after the third lane fails, worst 30 cycles at the ports
       against 32)

   * - DR-4
     - Lane skew and bit offsets were left out of the latency budget.
     - medium
     - Latency counts from the receive word in which the first beat is
       complete on every lane. The deskew stages count, the channel skew
       does not.
     - tb_fwd latency_skew0 and latency_skew_max

   * - DR-5
     - Order per direction conflicts with round robin over stacks and with a
       stalled stack not blocking others.
     - medium
     - Order is kept per stack in each direction, as the specification
       states.
     - hop model (order per stack), tb_sfb stalled stack, tb_fwd stall

   * - DR-6
     - Low-power entry needed both requests at once and so never happened.
     - medium
     - The first request is held pending until the other neighbor asks, the
       waiting neighbor sends payload, or a timeout.
     - hop model (both request orders), tb_lpc (both orders, timeout,
       payload), tb_fwd lp_order_a, lp_order_b, lp_timeout_a, lp_payload_a,
       lp_replay

   * - DR-7
     - A corrupted NOP on an idle hop leaves NAK state set for ever.
     - medium
     - A good NOP whose sequence field equals the expected number clears NAK
       state.
     - hop model, tb_lrx idle-hop NOP case, tb_fwd fresh_nak, lp_nop

   * - DR-8
     - A replay ring indexed by sequence number breaks at the wrap when its
       depth does not divide 256.
     - medium
     - The ring has its own pointers and each descriptor holds its sequence
       number.
     - tb_txs RPLY_DEPTH 48 through several wraps with NAKs, tb_fwd window48

   * - DR-9
     - Depth 4 cannot absorb synchronizer lag on both sides of the elastic
       buffer.
     - medium
     - Both skip decisions are taken on the read side, which reads at a set
       distance behind the write pointer instead of waiting for it (EB-1 to
       EB-5).
     - tb_rxeb at depths 4, 8 and 16, make formal (mrt_rxeb); tb_fwd
       retrain_rx_reset_eb4 (+300 ppm) and retrain_rx_reset_eb16 (-300 ppm)

   * - DR-10
     - With 128 flits outstanding and all lost, the next NOP looks like a
       duplicate and no NAK is sent.
     - low
     - A sender never has more than 127 flits unacknowledged.
     - hop model (3-bit analogue), make formal mrt_rply seq3 (at most 3
       of 8 numbers unacknowledged), tb_fwd deaf127

   * - DR-11
     - Landing storage in spare RAM entries does not fit the macros.
     - low
     - Landing storage is made of flops.
     - make synth (landing storage is one flop register per slot, no
       inferred memory)

   * - R-1
     - A burst turns a skip set into a data beat, the descramblers slip, and
       with no unacknowledged flits nothing ever triggers a retrain.
     - high
     - A port retrains its hop when no good flit has arrived for
       RETRAIN_CFG.IDLE_LIMIT flit slots.
     - tb_trn idle-limit trigger, tb_fwd skip_burst; tb_fwd
       retrain_idle_limit

   * - R-2
     - A low-power grant crosses a payload flit in flight and the retimer
       idles holding it.
     - high
     - Neighbors confirm the grant and stop payload. The retimer checks
       emptiness again before it enters idle and otherwise cancels.
     - hop model (grant, confirm, cancel), tb_lpc, tb_fwd
       lp_flit_at_grant and lp_cross

   * - R-3
     - A neighbor that lost its state resumes against the retimer's stale
       sequence and credit state.
     - high
     - TRN_DETECT carries a kept flag. If either end is fresh, both clear the
       hop's link-layer state and report link down.
     - hop model (neighbor reset), tb_trn fresh side, tb_fwd reset;
       tb_fwd link_down (the fresh hop starts at seq 0, neighbor B sees
       no gap)

   * - R-4
     - A corrupted sfb entry is replayed for ever and blocks every stack.
     - medium
     - RETRAIN_LIMIT retrains without progress take the hop to link down
       with a fatal error naming the entry. A commit from the hop counts as
       progress only while nothing waits for acknowledgment toward it, so the
       neighbor's own traffic does not hold the hop up.
     - tb_trn retrain limit, tb_fwd link_down with neighbor B idle and
       tb_fwd link_down_busy with B still sending

   * - R-5
     - At 8 lanes a replayed flit waits behind a NOP started while its read
       was in flight and reaches the wire after 14 to 16 cycles.
     - medium
     - A transmitter may send extra skip sets between flits, and fills the
       gap with them instead of a NOP.
     - transmit pipeline model (11 cycles at 8 lanes), tb_txs
       replay_worst8 and replay_worst8_odd, tb_fwd errors_width8

   * - EB-1
     - The fill estimate changes only at whole periods from the read edge, so
       the band can't be placed, and one watermark per depth serves neither
       rate at depth 4 (16 lanes at a mark of 1 is 0.19 period from the
       guard, 8 lanes at a mark of 0 reads before the write at -300 ppm).
     - high
     - The pointer is also sampled on the falling edge of clk, so the
       estimate has half-beat bins half a period from the read edge. The
       marks are set in half beats and hold at both rates. The band and its
       margins are worked out per depth and rate in the specification.
     - mrt_rxeb_chk read age window in every run with mrt_rxeb; tb_rxeb at
       depths 4, 8 and 16, +-300 ppm, 16 and 8 lanes; make formal mrt_rxeb
       d4_full, d4_half, d8_full, d8_half

   * - EB-2
     - The write pointer becomes the phase reference, but its path to the
       synchronizer and the storage to read register paths are untimed, and
       a clock group would override any bound on them.
     - high
     - The pointer path is bounded at 300 ps and the storage paths at 900 ps
       with set_max_delay -ignore_clock_latency. Every other crossing has a
       false path of its own and the clock groups are gone. Both bounds are
       in the margin arithmetic.
     - syn/constraints.sdc read by OpenSTA on a plain synthesis of mrt_rxeb
       (pointer path 120 to 130 ps, storage path 445 to 562 ps at depths 4
       to 16); make synth at depth 8 (pointer path 112 ps against 300)

   * - EB-3
     - The skip decision reads the head's tag, which crosses from x_rx_clk
       with no timing on the read side.
     - medium
     - The tag flops are timed like the data flops to every read-side flop
       they reach. The deletion takes the head's tag from flops loaded a
       cycle ahead, which a deletion's fill of 5 or more places inside the
       safe window, and the insertion reads the head only inside it.
     - mrt_rxeb_chk read age window for the head and, on a deletion, the
       beat behind it, and the age of the head a cycle before a deletion
       (a_early_skip_matches_head); the same sta check as EB-2

   * - EB-4
     - At depth 4 one beat of estimate resolution can't flag an overflow or
       underflow before a wrong beat is delivered.
     - high
     - The estimate has half-beat resolution. A read outside the safe window
       is flagged before the beat leaves, a skip beat goes out in its place,
       EB_ERR counts it and the read side restarts at the set distance. The
       write side no longer drops beats.
     - mrt_rxeb_chk (flags only at the marks, every flag on a marked beat);
       make formal mrt_rxeb (no flag under bounded drift); tb_rxeb at skip
       interval 4,096 and 300 ppm, where the flags fire

   * - EB-5
     - After a receive reset alone the write side runs ahead while the read
       side leaves reset, and at depth 4 the first beats are overwritten
       before their first read.
     - medium
     - The read side starts at the set distance behind the first pointer it
       sees when the fill is already past it.
     - tb_rxeb rxreset and corereset runs; tb_fwd retrain_rx_reset_eb4

   * - LS-1
     - A symbol error at byte 2 (the ACK field) is corrected. The patch
       record replaces the header and then XORs the error value at byte 2
       again, which writes the received header back. The RAM and the
       landing read carry a wrong header, the outgoing CRC update is off and
       every replay fails the same way.
     - high
     - The header is replaced from the corrected header alone, and values
       are XORed only at byte positions 4 to 255 (values at 0 to 3 are
       dropped when the record is written). A slot is never read in its
       decision cycle, so no read sees the previous occupant's record.
     - mrt_sfb_chk (pair-0 header and whole read words against the record,
       no read in the decision cycle); tb_sfb d64s4_ls1_s28 and
       d16s1_ls1_s29 (errors at bytes 2 and 0, read from the landing, from
       the RAM and again as a replay); tb_fwd land_header (corrected header
       symbols forwarded from the landing, from the RAM behind a backlog and
       as replays, every copy checked at neighbor B)

   * - LS-2
     - The landing read costs a clean flit up to three cycles. If a chosen
       flit that is not ready yet could lose its slot to a NOP, the worst
       slot phase reaches 24 or 25 cycles.
     - low
     - No NOP starts while a flit is chosen, waits for the read phase or is
       being read, or while a replay is pending, so the wire waits on skip
       sets and the read overlaps the slot alignment. The budget has a row
       for the landing read.
     - mrt_txs_chk a_nop_keeps_slot; tb_fwd land_phase_skew0 and
       land_phase_skew_max (clean latency per transmit slot phase at 16
       lanes), latency_skew0, latency_skew_max and fix_latency. At 8 lanes
       a NOP on offer is also held back once a flit is chosen, no NOP starts
       while a landing flit at E holds the port (mrt_txs_chk a_hold_no_nop
       and a_hold_nop_taken8, mrt_lrx_chk a_hold_at_expected, tb_txs hold8,
       hold8_odd, hold16 and hold_faults8), and mrt_ftx starts in the read
       phase of the sfb. tb_fwd land_phase_width8_skew0,
       land_phase_width8_skew_max, latency_eb4_width8, latency_eb16_width8
       and fix_latency_width8 meet 24 for clean flits at every slot phase,
       28 with a skip set and 36 for corrected flits (known issues).

   * - LS-3
     - After an elastic buffer restart, beats 2 and 3 of a flit arrive
       without 0 and 1. Its closing beat is suppressed by the four-beat rule,
       so the flit vanishes with no count and the NAK comes a flit later.
     - low
     - A closing beat less than four flit beats after the last one that
       ended a flit is too early. mrt_port marks it with its own tag, which
       fdec, lrx and the landing storage take for a skip beat, and mrt_lrx
       raises a framing event with a NAK, PROTO_ERR and log code 0x0F.
     - mrt_lrx_chk a_close_spacing; tb_lrx early_truncated, early_garbage,
       early_burst, early_random, early_back_to_back and early_outages;
       tb_fwd frame_eb_near_skip_a (elastic buffer restarts beside skip sets
       give too-early closing beats, counted and logged at the ports),
       frame_eb_over_a, frame_eb_under_b, frame_eb_over_width8,
       frame_garbage_a, frame_garbage_width8_b and frame_word_drop (no good
       flit lost or duplicated, counters and log)

   * - CT-1
     - A cut-through flit is nullified by complementing the CRC field it
       received, with the header delta applied. When the incoming flit was
       itself nullified, the result is a valid CRC, and the downstream
       neighbor commits a flit that the retimer dropped.
     - high
     - The nullified CRC is the complement of a CRC that mrt_txs computes
       over the bytes it sent, never derived from the incoming field.
     - hop model hop_cut (neighbor A nullifies a flit that port B cuts
       through). mrt_txs_chk recomputes the CRC field of every cut-through
       copy. tb_txs ct16, ct8 and ct_faults16 (corrected, failed and
       beat-lost flits nullified), tb_fwd ct_null_upstream (a nullified flit
       from each neighbor, cut through on an idle port) and ct_errors and
       ct_errors_width8 (nullified flits among CRC errors and corrected
       flits at random).

   * - CT-2
     - A kept flit that is still being cut through stays in its stack queue,
       is chosen again by the round robin and reaches the neighbor twice
       when the cut-through copy ends good.
     - high
     - A flit kept clean is held out of its stack queue from its commit
       until its last beat. A good copy counts as sent from the queue, and a
       nullified one puts the flit back at the head of its queue, ahead of
       later flits of its stack. A flit kept with a correction or by a
       broken stream cannot go out good and is queued at its commit.
     - transmit pipeline model run txpipe_ct (no flit chosen before the
       last beat, a kept flit sent good once) and its trace check
       txpipe_trace, whose seven cut-through traces mrt_txs follows cycle
       by cycle, the kept flit rejoining its queue included. The hop model cannot reach
       this case, because its port chooses nothing while a copy is on the
       wire. make formal mrt_sfb ct (bounded at depth 20: a held flit is
       never handed out from its queue, a good copy counts as a pop in the
       entry and credit checks, a nullified one is back at the head of its
       queue in the next cycle, only a clean decision is held) and
       ct_order (bounded at depth 14: a rejoin passes no earlier flit of its
       stack, which failed while corrected flits were held, see known
       issues). mrt_sfb_chk (the same properties), tb_sfb ct runs (held
       entry and its return at the queue head), tb_sfb ct_restack runs (a
       stream flit moved by a correction behind waiting flits of its stack),
       tb_txs ct_credit, and tb_fwd ct_credit (credits at the limit) and
       ct_hold (a flit of another stack gets its credit while a
       cut-through flit is on the wire).

   * - CT-3
     - A landing slot read before its decision applies the patch record of
       the slot's previous flit, so the cut-through beats carry that flit's
       header and error values.
     - medium
     - A read of a slot that is not decided applies no patch record.
     - Not in the models, which carry no flit data. mrt_sfb takes the
       stream beats from the receive beat itself, so they never pass the
       patch select. make formal mrt_sfb ct shows, bounded at depth 20 and
       for any content of the landing rows and patch records, that every
       stream beat is the receive beat of the cycle before.
       mrt_sfb_chk a_ct_stream_raw and the tb_sfb ct runs check the same in
       simulation, and mrt_txs_chk checks that stream beats go out
       unpatched. No run aims at a slot that last held a corrected flit,
       which tb_fwd ct_errors meets only at random.

   * - CT-4
     - A NAK that goes out in a nullified flit is lost if the receiver
       ignores the flit's fields, because the sender has already cleared its
       NAK request. The hop then waits for the replay timer.
     - medium
     - A receiver takes the ACK, NAK and credit fields of a nullified
       payload flit or NOP as from a good NOP.
     - hop model hop_null (any flit may be nullified, NAK state always
       clears). The receive side passes at the RTL in the tb_lrx nullified
       runs, which check the ACK and NAK fields of every nullified flit (so
       no separate null_fields run was written), and in tb_fwd null_nak and
       null_nak_b (a NAK from neighbor A or B in a nullified NOP and in a
       nullified payload flit). The retimer's own NAK in a nullified
       cut-through flit runs in tb_fwd ct_nak_in_null, and a neighbor's NAK
       that meets a cut-through flit on the wire in ct_nak.

   * - CT-5
     - The latency limits of 24, 28 and 36 cycles apply at every transmit
       slot phase at both widths. At 8 lanes a NOP that starts just before a
       flit's commit costs the flit most of an 8-cycle slot, so clean flits
       took up to 26 and 27 cycles at slot phases 0 and 3.
     - medium
     - mrt_txs starts no NOP while the header of a sendable payload flit at
       E has landed in the other port and waits for its decision, and sends
       one-beat skip sets instead. Duplicates and flits behind a gap start
       no hold, a dropped flit ends it at once, and a NOP with ACK or credit
       news follows a hold that ended without a flit. mrt_ftx leaves idle in
       the read phase of the sfb, which takes one more cycle off.
     - mrt_txs_chk a_hold_no_nop and a_hold_nop_taken8, mrt_lrx_chk
       a_hold_at_expected; tb_txs hold8, hold8_odd, hold16 and
       hold_faults8; tb_fwd land_phase_width8_skew0,
       land_phase_width8_skew_max, latency_eb4_width8, latency_eb16_width8
       and fix_latency_width8 (worst per slot phase in each log, 24 at
       most), and dup_replay_width8 (long upstream replay of duplicates with
       CRC error bursts, ACKs and credits still reach both neighbors with no
       replay timeout)
