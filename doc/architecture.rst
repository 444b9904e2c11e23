Meuse-RT architecture
=====================

Each direction of the retimer is a store-and-forward pipeline. A flit that
arrives on port A is aligned and descrambled in A's receive clock domain,
crosses into the core clock through an elastic buffer, has its syndromes and
CRC accumulated beat by beat while it lands in flop storage, and is committed
into the store-and-forward buffer (sfb) once it is known good and in sequence.
The transmit scheduler of port B then sends it under B's own sequence number,
acknowledgment and credit fields, with the CRC carried across by a linear
update. The receive side never stalls, because the upstream sender's credits
already hold a place for every payload flit it sends.

::

   a_rx -> rxln_a -> rxeb_a => fdec_a, lrx_a -> sfb_ab -> txs_b -> ftx_b -> b_tx
                                                 rply_b
   a_tx <- ftx_a <- txs_a <- sfb_ba <- lrx_b, fdec_b <= rxeb_b <- rxln_b <- b_rx
            rply_a
   trn_a  sb_a              csr (APB, sideband access)          trn_b  sb_b

Each lrx also passes the ACK, NAK and credit fields it reads to the rply and
txs of its own port, and each rply frees entries in the sfb that feeds it.
Port A's transmitter returns the credits of sfb_ab, which A's neighbor fills,
and carries lrx_a's acknowledgments.

Clocks and resets
-----------------

``mrt_top`` synchronizes the three resets with ``mrt_rst_sync``: ``rst_n``
onto ``clk`` and each ``x_rx_rst_n`` onto its ``x_rx_clk``. Units receive the
synchronized resets. The receive front end (``mrt_rxln`` and the write side of
``mrt_rxeb``) runs on the port's receive clock. Everything else runs on
``clk``. Static configuration from the training logic reaches ``mrt_rxln``
through ``mrt_cdc_bus`` inside ``mrt_rxln``, and status comes back the same
way. It changes only while the port is not active.

Units
-----

========= ========= ===== =======================================================
Unit      Instances Clock Job
========= ========= ===== =======================================================
mrt_rxln  per port  rx    bit alignment, deskew, lane pattern checks, remap,
                          descrambling, skip and SDS detection, beat tagging
mrt_rxeb  per port  rx/clk elastic buffer of tagged beats, skip delete and insert
mrt_fdec  per port  clk   RS syndromes per beat, verdict per flit, correction path
mrt_lrx   per port  clk   framing check, CRC, sequence check, ACK/NAK, replay timer
mrt_sfb   per dir   clk   landing storage, SRAM, stack queues, free list, credits
mrt_rply  per port  clk   replay descriptor ring, go-back-N, entry freeing
mrt_txs   per port  clk   slot scheduling, DRR, NOPs, skip sets, header rewrite,
                          CRC delta
mrt_ftx   per port  clk   RS encoder, scrambler, training sets, SDS, lane steering
mrt_trn   per port  clk   link state machine, training handshakes, retrain triggers
mrt_sb    per port  clk   sideband physical layer and message transport
mrt_csr   one       clk   APB4, sideband register access, registers, counters, irq
========= ========= ===== =======================================================

Signals between units
---------------------

Names below are the unit's port names. ``NS`` is NUM_STACKS, ``EW`` is the
sfb entry index width (log2 SFB_DEPTH, 6 at the default), ``SW`` is 8 (a
sequence number) and ``B`` is 512 (a beat). Pulses are one clk cycle wide.

Receive beat stream
~~~~~~~~~~~~~~~~~~~

mrt_rxln writes beats into mrt_rxeb in the receive domain, and mrt_rxeb reads
them out in the core domain to mrt_fdec, mrt_lrx and the landing storage of
mrt_sfb in parallel.

==================== ===== ===================================================
Signal               Width Meaning
==================== ===== ===================================================
rxeb_wr_valid        1     a beat is written (rx domain, at most one per cycle,
                           at most one per two cycles at 8 lanes)
rxeb_wr_tag          3     {skip, beat index}
rxeb_wr_data         B     descrambled beat
rxeb_rd_valid        1     a beat is delivered (clk domain)
rxeb_rd_tag          3     {skip, beat index}
rxeb_rd_data         B     beat
==================== ===== ===================================================

A flit beat with index 3 closes a flit. A skip beat never closes a flit,
whatever its index bits. mrt_fdec, mrt_lrx and the landing
storage each see exactly one flit per closing beat, in the same order, so they
need no flit identifier between them. The flit is well formed only if the
three beats before the closing beat were valid flit beats with indices 0, 1
and 2 and no skip beat came between them. mrt_lrx judges this and drops a
malformed flit like a bad one.

mrt_rxln and mrt_trn
~~~~~~~~~~~~~~~~~~~~

=================== ===== === =====================================================
Signal              Width Dir Meaning (clk domain, crossing inside mrt_rxln)
=================== ===== === =====================================================
trn_rx_mode         2     in  0 off, 1 train (per-lane alignment and checks),
                              2 data (deskew the mapped lanes, find SDS, deliver)
trn_rx_width8       1     in  8-lane mode
trn_rx_map          80    in  physical receive lane of logical lane L in bits
                              5L+4:5L
trn_rx_test_start   1     in  pulse: start a 1,024-word lane test window
rxln_lane_locked    18    out lane has bit and word alignment to training sets
rxln_lane_id        90    out transmit lane number seen in TS word 1, 5 bits a lane
rxln_test_done      1     out pulse: lane test window finished, results below valid
rxln_lane_good      18    out lane passed the window (aligned, consistent id, at
                              most 2 words in error)
rxln_lane_errors    198   out words in error per lane over the window, 11 bits each
rxln_deskewed       1     out data mode: mapped lanes deskewed, looking for SDS
rxln_active         1     out data mode: SDS seen, beats flowing
rxln_align_lost     1     out data mode: no skip set seen for 16,384 beats, or
                              the front end was reset
=================== ===== === =====================================================

mrt_ftx and mrt_trn
~~~~~~~~~~~~~~~~~~~

=================== ===== === =====================================================
Signal              Width Dir Meaning
=================== ===== === =====================================================
trn_tx_mode         2     in  0 idle, 1 training sets, 2 data
trn_tx_lanes        18    in  physical lanes driven, the others idle
trn_tx_width8       1     in  8-lane mode
trn_tx_map          80    in  physical transmit lane of logical lane L
ftx_ts_end          1     out pulse: the last word of a training set is on the wire
ftx_data_active     1     out the SDS has been sent and flit beats are flowing
=================== ===== === =====================================================

When trn_tx_mode changes from 1 to 2, mrt_ftx finishes the training set in
progress, sends one SDS, loads the scrambler seeds and starts taking beats from
mrt_txs. A change to 0 idles the lanes at once, a change from 0 to 2 sends the
SDS at once, and a change from 2 to 1 takes effect at the next beat boundary
with the training set starting at word 0. A beat accepted in cycle t is on
x_tx_data in cycle t+3. ftx_ts_end is high while word 7 of a training set is on
x_tx_data, and ftx_data_active while skip set or flit words are. If no beat is
offered while ftx_beat_ready is high, a skip set is sent.

A lane of mrt_rxln that has lost lock tries each bit offset for one training
set and locks when the marker appears again at the same offset eight words
later. In train mode it unlocks after two missing markers in a row, and in data
mode locked lanes stay locked. During the lane test window every word of a lane
that is not locked counts as an error, and so does a word that differs from
the expected training set word. A lane is good only if it is still locked at
the end of the window. At 8 lanes the SDS and the skip set are recognised on
their first word time. The status outputs lag the receive side by up to about
10 clk cycles. rxln_align_lost is set by a reset of either domain and stays
set until trn_rx_mode leaves 2. The receive side has four stages after its
input register: bit alignment, remap with deskew, descramble, and the write
into the elastic buffer.

mrt_txs and mrt_ftx
~~~~~~~~~~~~~~~~~~~

=================== ===== === =====================================================
Signal              Width Dir Meaning
=================== ===== === =====================================================
ftx_beat_ready      1     out mrt_ftx takes the beat presented in this cycle. High
                              every cycle in data mode at 16 lanes, every other
                              cycle at 8 lanes, low otherwise
txs_beat_kind       2     in  1 flit beat, 2 skip set, 0 nothing. mrt_ftx sends
                              a skip set for nothing, so it may come only
                              between flits
txs_beat_idx        2     in  beat index of a flit beat
txs_beat_data       B     in  beat with header and CRC final. Parity bytes are
                              ignored and filled by the RS encoder
=================== ===== === =====================================================

mrt_lrx and mrt_fdec
~~~~~~~~~~~~~~~~~~~~

=================== ===== =========================================================
Signal              Width Meaning
=================== ===== =========================================================
fdec_verdict_valid  1     pulse, one per closing beat, two cycles after it
fdec_clean          1     both codewords have zero syndromes
fdec_syndromes      64    syndromes of the last verdict, S_i of codeword c in bits
                          8(4c+i)+7 to 8(4c+i), held until the next verdict
fdec_fixable        1     nonzero syndromes. The flit waits for its correction
                          result. Tied to 0 until the correction path is
                          connected, so such a flit is uncorrectable
fdec_fix_valid      1     pulse, exactly 8 cycles after the verdict of every flit
                          with fdec_fixable, in verdict order
fdec_fix_bytes      32    corrected byte positions, 8 bits each, codeword 0 first,
                          unused slots 0
fdec_fix_values     32    their error values, XORed into the landing copy
fdec_fix_count      3     number of corrected bytes (1 to 4). 0 means the flit is
                          uncorrectable
=================== ===== =========================================================

mrt_lrx and mrt_sfb (the direction it feeds)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ===== === =====================================================
Signal              Width Dir Meaning
=================== ===== === =====================================================
lrx_commit_valid    1     out pulse: decision on the oldest landed flit, in order
lrx_commit_keep     1     out 1 commit as payload of lrx_commit_stack, 0 discard
lrx_commit_stack    2     out stack of a committed flit
sfb_credit_ok       NS    in  a commit of stack s in this cycle is covered by a
                              granted credit (accounts for every earlier commit)
sfb_commit_done     1     in  pulse: the oldest committed flit is written and may
                              be acknowledged
=================== ===== === =====================================================

lrx_commit_valid comes in the verdict cycle, two cycles after the closing
beat, for every closing beat, even while the hop is not active (keep is then
0), so the landing storage stays in step. It is combinational from lrx flops,
the verdict and sfb_credit_ok, so sfb_credit_ok must not depend on
lrx_commit_* in the same cycle. lrx_ack_seq shows a sfb_commit_done of cycle t
in cycle t+1.

Landing storage has 8 slots, released in arrival order. With back-to-back
flits and a decision at most 14 cycles after the closing beat (3 cycles plus
the 11-cycle correction shadow), at most 7 slots are in use. A kept flit is
copied into the RAM in decision order, one beat pair per even cycle, and
sfb_commit_done pulses in the cycle after the second write, 4 or 5 cycles
after the decision when no copy is waiting. An entry may be freed before its
RAM copy is written, and the stale copy is then still written ahead of any
new one.

mrt_lrx and its port's mrt_txs and mrt_rply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ===== === =====================================================
Signal              Width Dir Meaning
=================== ===== === =====================================================
lrx_ack_seq         SW    out cumulative ACK to send (last committed and written)
lrx_nak_req         1     out level: a NAK is owed. The next header sent carries
                              nak = 1
txs_nak_sent        1     in  pulse: a header with nak = 1 has been sent
lrx_cr_valid        1     out pulse: credit field of a good flit
lrx_cr_stack        2     out its stack
lrx_cr_count        8     out its cumulative count
lrx_rxack_valid     1     out pulse: ACK field of a good flit
lrx_rxack_seq       SW    out ACK or NAK sequence number received
lrx_rxack_nak       1     out the field was a NAK
lrx_timeout         1     out pulse: replay timer expired
rply_outstanding    1     in  flits are unacknowledged (timer runs)
rply_progress       1     in  pulse: an ACK freed at least one flit (timer restarts)
=================== ===== === =====================================================

lrx_rxack_* and lrx_cr_* come out in the verdict cycle. lrx_cr_valid pulses
only when the count is 1 to 127 ahead of the count mrt_lrx holds. The replay
timer counts cycles in which the hop is active, rply_outstanding is high and
rply_progress is low, and lrx_timeout pulses in the cycle after the
REPLAY_TIMEOUT-th such cycle in a row. mrt_lrx also has event pulses for the
counters and the error log, a level lrx_nak_state for the low-power check,
and lrx_err_hdr, the received header of the flit behind the latest error pulse.

mrt_sfb and mrt_txs (the port it feeds)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ====== === ====================================================
Signal              Width  Dir Meaning
=================== ====== === ====================================================
sfb_q_valid         NS     out stack queue holds a committed flit
sfb_q_head          NS*EW  out entry at the head of each stack queue
txs_q_pop           1      in  pulse: the head of txs_q_stack leaves its queue
txs_q_stack         2      in
txs_rd_valid        1      in  request to read entry txs_rd_entry
txs_rd_entry        EW     in
sfb_rd_ready        1      out the request is accepted in this cycle
sfb_rd_valid        1      out a beat of the read flit
sfb_rd_idx          2      out its index
sfb_rd_data         B      out the beat as received (old header and CRC)
=================== ====== === ====================================================

A committed flit is at the head of its queue from the cycle after its commit
decision. A RAM read returns beats 0 to 3 on four consecutive cycles starting
SFB_RD_LAT = 2 cycles after the accepting cycle. sfb_rd_ready is high only in
the cycles that line up with the RAM's read phase, and a read of an entry
whose RAM write has not finished is served from landing storage with the same
timing.

The bypass saves the RAM read for a flit that finds its stack queue empty.

=================== ====== === ====================================================
Signal              Width  Dir Meaning
=================== ====== === ====================================================
sfb_byp_valid       1      out pulse, the cycle after a commit that found its stack
                               queue empty: the flit is the head of that queue
sfb_byp_stack       2      out its stack
sfb_byp_entry       EW     out its entry
sfb_byp_flit        2048   out the flit from landing storage, held for at least
                               four cycles after sfb_byp_valid
=================== ====== === ====================================================

Only one bypass flit is on offer at a time. A commit that finds its queue
empty gets sfb_byp_valid only if the previous sfb_byp_valid was at least 5
cycles earlier, and otherwise mrt_txs reads the flit like any other.
sfb_rd_ready is high in every odd cycle except the one in which the second
beat pair of an accepted read is fetched, so back-to-back reads are accepted
every four cycles.

sfb_clear (pulse, fresh link-up of the upstream hop) sets every credit count
and outstanding credit to 0. Occupied entries stay. sfb_flush (pulse, link
down of the downstream hop) starts a drain that pops one queued entry per
cycle in cycles without txs_q_pop and rply_free_valid, frees it and pulses
sfb_dropped. sfb_empty is high when every entry is free. Landing slots
awaiting a decision are not counted, because NOPs pass through them all the
time.

mrt_txs takes a bypass flit by popping it from its queue in the cycle of
sfb_byp_valid or in one of the next three cycles, and then sends its beats from
sfb_byp_flit. A later replay of the flit reads the RAM like any other.

mrt_sfb credits to the opposite port's mrt_txs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ====== === ====================================================
Signal              Width  Dir Meaning
=================== ====== === ====================================================
sfb_cr_count        NS*8   out cumulative credit count of each stack
=================== ====== === ====================================================

mrt_rply, mrt_txs and mrt_sfb
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ===== === =====================================================
Signal              Width Dir Meaning (at mrt_rply)
=================== ===== === =====================================================
txs_push_valid      1     in  pulse: a new payload flit takes the next sequence number
txs_push_entry      EW    in
txs_push_stack      2     in
rply_next_seq       SW    out sequence number the next push takes
rply_full           1     out no push allowed (ring full or 127 unacknowledged)
rply_replay_valid   1     out a replay is in progress, head below
rply_replay_entry   EW    out
rply_replay_seq     SW    out
txs_replay_pop      1     in  pulse: the replay head has been scheduled
rply_replay_start   1     out pulse: a NAK or timeout restarted the replay. mrt_txs
                              takes back chosen slots not yet on the wire
rply_free_valid     1     out pulse: free entry rply_free_entry in the sfb feeding
rply_free_entry     EW    out this port
=================== ===== === =====================================================

mrt_csr
~~~~~~~

mrt_csr drives the acting values on its cfg_* outputs: 0 becomes 1 for
REPLAY_TIMEOUT and for each DRR_QUANTUM byte, and each POOL_CAP byte is
limited to the pool size.

mrt_sb clients
~~~~~~~~~~~~~~

mrt_sb has one transmit and one receive message port per client. A message
port carries the 52 bits of opcode and body. mrt_sb adds the sequence number
and CRC. Clients are mrt_trn (TRN and LP), mrt_csr (REG_RD, REG_WR, REG_CPL,
ERR_RPT, IRQ) and the other port's mrt_sb (FWD).

=================== ===== === =====================================================
Signal              Width Dir Meaning (per client c)
=================== ===== === =====================================================
c_sb_tx_valid       1     in  message to send
c_sb_tx_msg         52    in  {body[47:0], opcode[3:0]}
sb_c_tx_ready       1     out accepted in this cycle
sb_c_rx_valid       1     out pulse: message received, delivered once in order
sb_c_rx_msg         52    out {body, opcode}
=================== ===== === =====================================================

Pipeline and latency budget
---------------------------

Counted from the receive word in which a flit's first beat is complete on every
lane, at 16 lanes with empty queues.

=========================================================== ======
Segment                                                      Cycles
=========================================================== ======
receive input register, deskew, remap, descramble, tag       4
elastic buffer at nominal fill, crossing included            5
beats 1 to 3 of the flit                                     3
syndrome and CRC final, verdict                              2
commit and slot decision                                     1
header rewrite, scramble and steer, output register          3
best case                                                    18
transmit slot alignment                                      up to 3
=========================================================== ======

Store-and-forward buffer
------------------------

Each sfb holds SFB_DEPTH flits in single-port SRAM of 1,024 bits by
2 x SFB_DEPTH words, two words per flit, built from fakeram7_64x256 macros
behind ``mrt_ram_sp``. Writes take even cycles and reads odd cycles, each
moving a beat pair, so one flit goes in and one comes out every four cycles
without arbitration. Landing storage in front of it is made of flops.

``mrt_ram_sp`` returns the word addressed in an enabled read cycle on rdata in
the next cycle and holds it until the next read. With MRT_ASAP7_MACROS it is
built from fakeram7_64x256 macros, 4 columns by 2 rows for the default
1,024 x 128 buffer.

The replay ring stores entry numbers, not data, and a replay reads the same
RAM. An entry is freed only when the downstream neighbor acknowledges it.

Wrappers
--------

``mrt_cdc_bus`` loads src_data on a src_valid pulse and raises src_busy until
the destination has acknowledged. A src_valid while src_busy is high is
dropped, and the bound checker flags it. dst_valid is a one-cycle pulse and
dst_data holds between pulses. ``mrt_sync`` synchronizes each bit on its own,
so a multi-bit value through it must be gray coded or held stable.
``mrt_rst_sync`` asserts asynchronously and releases after two flops.
