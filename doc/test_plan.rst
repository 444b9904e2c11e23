Test plan
=========

Proved properties
-----------------

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` as its
own sby job, ``FORMAL_JOBS`` at a time, each under a wall-clock limit of
``FORMAL_LIMIT`` seconds (600 by default). A task passes only when sby writes
PASS to its status file, so a failed assertion, an unreached cover, an
undecided induction, an error or a task cut by the limit fails the target.
``PROOFS`` narrows the run to the named ``.sby`` files.

Each proved property is repeated as a concurrent assertion in the bound
checker of its unit, so that it is also checked in every simulation run that
contains the unit. The table pairs them. Harness lines that only tie the
harness model to the unit state (queue contents, pointers, shadow tables) are
induction invariants and have no checker twin.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Proof task
     - Property
     - Checker assertion
   * - mrt_lrx seq8, seq3
     - Every closing beat gets exactly one decision, in arrival order, at
       most 11 cycles after it, with at most three flits waiting behind a
       correction.
     - mrt_lrx_chk a_decision_has_close, a_decision_bounded,
       a_pend_no_overflow
   * - mrt_lrx seq8, seq3
     - A correction result meets its own flit at the head of the queue, and
       the decision uses the corrected header.
     - mrt_lrx_chk a_fix_meets_waiting_head (the corrected header is
       checked by the proof only, against the port timing of mrt_lrx_fix)
   * - mrt_lrx seq8, seq3
     - Only flit E is committed, E steps by one per commit, and a commit
       needs a credit.
     - mrt_lrx_chk a_keep_is_expected, a_expected_steps, a_expected_holds,
       a_keep_has_credit
   * - mrt_lrx seq8, seq3
     - A good payload flit E with a credit is kept, one ahead of E is a gap
       with a NAK and one behind E a duplicate without a NAK.
     - mrt_lrx_chk a_expected_kept, a_ahead_is_gap, a_behind_is_duplicate
   * - mrt_lrx seq8, seq3
     - The ACK is E-1 less the commits not yet written, moves one flit per
       write, and names a flit in the cycle after its write.
     - mrt_lrx_chk a_ack_not_ahead, a_ack_moves_on_done, a_ack_progress
   * - mrt_lrx seq8, seq3
     - No second NAK while in NAK state.
     - mrt_lrx_chk a_nak_once
   * - mrt_lrx ack8, ack3
     - A kept flit that finds no copy waiting is named by the ACK at most 6
       cycles after its decision.
     - mrt_lrx_chk a_ack_bound
   * - mrt_lrx ack8, ack3
     - Every kept flit, behind a correction or not, is named by the ACK at
       most 17 cycles after its closing beat.
     - mrt_lrx_chk a_ack_bound_after_fix
   * - mrt_rply seq8, seq3
     - At most 2^(SEQ_W-1) - 1 flits unacknowledged, replay from the oldest
       unacknowledged flit, descriptors freed in push order.
     - mrt_rply_chk a_unacked_limit, a_replay_start_oldest, a_replay_head,
       a_free_order
   * - mrt_rply seq8, seq3
     - The last descriptor an ACK covers is freed at most RPLY_DEPTH + 1
       cycles after the ACK.
     - mrt_rply_chk a_free_bound
   * - mrt_sfb bmc (bounded)
     - Per stack, occupied plus outstanding entries stay within 4 +
       POOL_CAP, the pool used stays within the pool and the sum within
       SFB_DEPTH. Outstanding and cumulative counts match the grants and
       commits, credit_ok is outstanding > 0, and at most one stack is
       granted per cycle.
     - mrt_sfb_chk a_owned_within_cap, a_owned_within_depth,
       a_pool_within_size, a_outstanding_matches, a_count_matches_grants,
       a_credit_ok, a_one_grant
   * - mrt_sfb bmc (bounded)
     - Every kept commit gets an entry taken from the free list, every
       entry is free, queued on exactly one stack or held, and the free
       count and the occupied count of each stack agree with them.
     - mrt_sfb_chk a_keep_allocates, a_alloc_is_free,
       a_alloc_from_free_list, a_free_list_count, a_entries_conserved,
       a_occupied_matches, a_free_once
   * - mrt_sfb bmc (bounded)
     - Each stack queue gives its entries back in commit order.
     - mrt_sfb_chk a_queue_order, a_queue_count

The mrt_lrx harness feeds back-to-back flits with a free header and CRC
field, free clean and fixable verdicts and free correction results within the
rules of mrt_fdec (result 8 cycles after a fixable verdict, at most four
distinct positions, zero count for an uncorrectable flit). The CRC of the
flit and the correction check mrt_lrx_fix are cut, so their CRC results are
free, and the harness gives mrt_lrx_fix its port timing (the patched header
and an RS pass for a non-zero count, one cycle after fdec_fix_valid). Its sfb stub writes kept
flits in order, in tasks ack8 and ack3 no later than the sfb copy engine
does: 5 cycles after the decision or 4 cycles after the previous write,
whichever is later. The 17-cycle bound is the 11-cycle decision of a
corrected flit plus that copy time and one cycle to the ACK, and it holds for
every flit behind a correction because closing beats are at least four
cycles apart. The copy time itself is not proved. It is checked end to end by
a_ack_bound_after_fix in every run with the real mrt_sfb.

The mrt_sfb harness sends no beats, because the landing storage and the RAM
hold data only. It keeps a shadow of every entry (free, queued on a stack at
a position, or held) and of each stack queue, and asserts that the free ring
window, the linked lists, owners, heads and tails of the unit match it. The
task bmc checks these at SFB_DEPTH 10 and NUM_STACKS 2 (a shared pool of 2)
up to depth 14, which is a bounded result only. The task cover shows that
this depth reaches a full buffer, stack 0 at its reserve and a cap of 1 with
the pool exhausted while stack 1 holds credit, and a flush drain with both
queues holding flits. A k-induction over the same invariants did not decide
within 40 minutes at SFB_DEPTH 10 or 16.
