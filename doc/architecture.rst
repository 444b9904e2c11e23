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

Top level and ports
-------------------

``mrt_top`` holds two instances of ``mrt_port`` (``u_port_a`` and
``u_port_b``), the two store-and-forward buffers (``u_sfb_ab`` and
``u_sfb_ba``), the register block ``mrt_csr``, the low-power coordinator
``mrt_lpc`` and the three reset synchronizers. ``mrt_port`` contains everything that belongs to one hop:
``mrt_rxln``, ``mrt_rxeb``, ``mrt_fdec``, ``mrt_lrx``, ``mrt_rply``,
``mrt_txs``, ``mrt_ftx``, ``mrt_trn``, ``mrt_sb`` and ``mrt_port_glue``.
``mrt_top`` and ``mrt_port`` only connect units and have no logic of their
own. The logic that joins the units of a port is in ``mrt_port_glue``
(``u_glue``), so make pnr can lay it out like any other unit.

We keep the buffers in ``mrt_top`` because each one joins the receive side of
one port to the transmit side of the other. A port therefore has two buffer
interfaces. The ``rxbuf_*`` side (with ``port_rx_*`` and ``lrx_commit_*``)
goes to the buffer it fills and carries the beats, the commit decisions and
that buffer's credit counts. The ``txbuf_*`` side (with ``txs_*`` and
``rply_free_*``) goes to the buffer it drains. With the buffers outside, both
ports are the same module and all cross wiring between the hops is in one
file. The only other link between the ports is the FWD message path of the
two ``mrt_sb`` instances.

``mrt_port_glue`` merges the event pulses of the port's units into the
per-hop counter vector, the seven interrupt events and one error log
candidate per cycle. When several errors arrive in one cycle it offers the
first of: fatal, CRC, uncorrectable, gap, no credit, unknown type, bad stack,
ACK window, credit window, NOP sequence, early closing beat, elastic buffer
overflow, underflow, lane loss, sideband CRC.

It also turns the corrected symbols that ``mrt_lrx`` reports, one per cycle
with the beat lane that carried it, into the ``evt_lane_fix`` pulse of its
physical receive lane through the receive lane map (at 8 lanes beat lane L
uses logical lane L mod 8). The symbol count of an accepted correction goes
from ``mrt_lrx`` to ``evt_corrected`` directly.

Between ``mrt_rxeb`` and the units that read the beat stream,
``mrt_port_glue`` holds the closing beat gate, which marks closing beats
that come too early (see Receive beat stream). It counts their framing
events in PROTO_ERR and logs them with code 0x0F.

Units
-----

============= ========= ====== ======================================================
Unit          Instances Clock  Job
============= ========= ====== ======================================================
mrt_rxln      per port  rx/clk bit alignment, deskew, lane pattern checks, remap,
                               descrambling, skip and SDS detection, beat tagging
mrt_rxeb      per port  rx/clk elastic buffer of tagged beats, skip delete and insert
mrt_fdec      per port  clk    RS syndromes per beat, verdict per flit, correction
mrt_lrx       per port  clk    framing check, CRC, sequence check, ACK/NAK, replay
                               timer, in-order wait and CRC check of corrected flits
mrt_sfb       per dir   clk    landing storage, SRAM, stack queues, free list,
                               credits
mrt_rply      per port  clk    replay descriptor ring, go-back-N, entry freeing
mrt_txs       per port  clk    slot scheduling, DRR, NOPs, skip sets, header
                               rewrite, CRC delta
mrt_ftx       per port  clk    RS encoder, scrambler, training sets, SDS, lane
                               steering
mrt_trn       per port  clk    link state machine, training handshakes, retrain
                               triggers
mrt_sb        per port  clk    sideband physical layer and message transport
mrt_port_glue per port  clk    closing beat gate, LP and TRN messages on the
                               training client, event merge, error log
                               candidate, corrected symbol lane
mrt_csr       one       clk    APB4, sideband register access, registers, counters,
                               irq
mrt_lpc       one       clk    low-power handshake with both neighbors, sleep and
                               wake of both ports
============= ========= ====== ======================================================

mrt_rxln
~~~~~~~~

Each of the 18 physical lanes has its own ``mrt_rxln_align``, which hunts for
the training set marker with a single comparator, one bit offset per set, and
locks when the marker shows up again at the same offset eight words later.
Once locked it tracks the word index inside the set, reads the lane number
from word 1 and counts words in error while the lane test window is open. In
data mode the mapped lanes are deskewed and remapped in one stage, the
logical lanes are checked for SDS and skip sets (12 of 16, or 6 of 8 lanes
matching), descrambled and packed into tagged beats.

The deskew delay of a logical lane is applied on the physical lane it maps
to, which picks one of four word taps, and the remap then selects each
logical lane from the 18 deskewed words. The first build selected each
logical lane from all 72 taps of all physical lanes at once, a 72-input
select on each of 512 bits, and a generic Yosys synthesis of the unit alone
gave 102,023 cells against 50,798 with the split (67,117 against 47,976
ASAP7 cells per port in make synth). The unit is still one of
the larger ones, because the 18 aligners each shift a 64-bit window by any
of 32 bit offsets and the remap is an 18-input select on every data bit.

The pipeline is the input register followed by four stages: aligned word,
deskew and remap, descramble, and the beat write into ``mrt_rxeb``. At 8 lanes
the first word of a beat waits in the descramble stage, and the second word is
descrambled on its way into ``mrt_rxeb`` and written with it in its own word
time. A beat is therefore stored at the fifth x_rx_clk edge after the one that
samples its last word at 16 lanes, and at the third at 8 lanes. The second
word takes its skip flag and keystream from flops, so the pattern match stays
off that path. All state is in flops. Configuration from ``mrt_trn`` and
status back to it cross in ``mrt_rxln_cross`` (see Clock crossings).

When data mode ends, for a retrain or low power, the pipeline still writes the
beats it holds, in order, up to the second cycle after the sequencer has left
ACTIVE at 16 lanes. At 8 lanes nothing is written after ACTIVE. By then
``trn_active`` is low and ``mrt_rxeb`` drains the last beats with the rest of
the cut flit, so the bound checker counts the beat order of an active period
up to that last write.

mrt_rxeb
~~~~~~~~

The elastic buffer is a flop array of EB_DEPTH beats of 515 bits (tag and
data), 8 beats at the default. The write side (rx_clk) stores every beat in the
next slot and publishes a gray write pointer. It never looks at the read side.
The read side (clk) samples that pointer through two synchronizers, one with
its first stage on the falling edge, and estimates the age of the head beat in
half beats. It starts at a set distance behind the pointer and then reads one
slot per read cycle without waiting for the pointer: every cycle at 16 lanes,
every other cycle at 8 lanes (``rxeb_rd_half``, sampled only while stopped).
The same estimate decides skip deletion and insertion at the head and flags an
overflow or underflow before a beat outside the safe window leaves. Such a
read goes out as a skip beat, and the read side restarts at the set distance.
The marks are the same at every depth, so depths 8 and 16 only add overflow
margin. The marks, the safe window and the margins per depth and rate are in
the Receive elastic buffer section of ``interface.rst``.

The read register takes the head, or on a deletion the beat behind it, straight
from the storage flops, so those paths and the pointer path to the first
synchronizer stages are bounded in ``syn/constraints.sdc``. The select between
the two drives all 512 data bits, so its control must not wait on a storage
read. At every edge the read side copies the skip tags of the head and of
the two beats behind it into flops, and at the next edge the pointer step
taken with the copy picks the one that belongs to the new head. A deletion
needs a fill of 5 or more, so that head was written at least 1.5 cycles (4
cycles at 8 lanes) before the copy. An insertion can come at a fill of 1,
when the head may not be written yet a cycle ahead, so it reads the head's
tag from the storage at the read. That tag sets only the pointer step and
the held flag. Neither tag adds a cycle to the read.

While ``rxeb_rd_enable`` (``trn_active``) is low the read side follows the
write side at the set distance and delivers nothing. Once the rising-edge
pointer sample has stood still for four cycles, the writer has stopped (low
power or a retrain), and the read side drops the beats at the head until the
fill is below the band. Otherwise a head parked in the band could start on a
beat from before the pause when ``trn_active`` rises ahead of the first new
write. The output is registered.

mrt_fdec
~~~~~~~~

Stage 1 reduces each flit beat to its contribution to the eight syndromes
(four per codeword) with constant XOR trees. Stage 2 folds that into the
running syndromes and, on the closing beat, registers the verdict and the
final syndromes, so the verdict comes two cycles after the closing beat. The
state is the 64-bit running syndrome and the registered outputs.

``mrt_fdec`` also follows the framing rule of ``mrt_lrx`` (beats 0 to 3 in a
row without a skip beat, and a too-early closing beat counts as a skip beat),
and a well-formed flit with nonzero syndromes is marked ``fdec_fixable`` in
its verdict and starts ``mrt_fdec_fix`` (Peterson solve in the log domain),
whose result leaves exactly 8 cycles after the verdict. Malformed flits are
dropped by ``mrt_lrx`` whatever their syndromes, so they never wait. Because a
well-formed flit needs four beats, two flits that wait for a correction are at
least four cycles apart.

mrt_lrx
~~~~~~~

``mrt_lrx`` checks the framing of every closing beat, runs the CRC in
``mrt_lrx_crc`` beside ``mrt_fdec`` (same two stages) and decides each flit
against E, the next expected sequence number. The checks are applied in the
order RS, CRC, type, stack, sequence number, credit, and only the first
failure is reported. The ACK, NAK and credit fields of every good flit of a
known type go to the port's ``mrt_rply`` and ``mrt_txs``.

A closing beat that ``mrt_port_glue`` marked too early (tag
``MRT_TAG_EARLY_CLOSE``, see Receive beat stream) is no flit to us. It
breaks the framing run like a skip beat and gets no decision and no
``lrx_commit_valid``. It raises a framing event instead, provided the hop is
active and a beat 0 has come since it turned active. ``lrx_err_framing``
pulses three cycles after the beat, and a NAK event follows the decisions of
every flit that closed before it. With the pending queue empty the NAK event
comes in the cycle its decision would have come. Otherwise we flag the newest
queue entry, and the NAK event comes right after that entry's decision, in
the same cycle. So a burst of early closing beats behind a corrected flit E
gives one NAK after E is kept, not one before it that E would then clear.
Several early closing beats behind one flit make one NAK event, which is all
the NAK state can tell apart, and the pulses still count each of them.

A clean flit with nothing ahead of it is decided in its verdict cycle, two
cycles after its closing beat. A flit marked ``fdec_fixable`` goes into a
pending queue of 8 entries (one per landing slot, since every pending flit
still has an undecided landing slot) and so does every flit that arrives while
the queue is not empty. The queue head is decided as soon as it is ready: at
once for a flit that does not wait, and for a waiting flit in the cycle after
its correction result, 11 cycles after its closing beat. Decisions therefore
stay in arrival order, the queue drains one flit per cycle (a NOP or a dropped
flit takes one cycle like any other), and no flit is decided later than 11
cycles after its closing beat. For example, with back-to-back flits F1 to F4
closing at cycles 0, 4, 8 and 12 and only F1 in error, F1 is decided at 11,
F2 at 12, F3 at 13 and F4 at 14, its own verdict cycle. The correction path
therefore adds 9 cycles to a corrected flit and at most 6 to the clean flits
caught behind it.

``mrt_lrx_fix`` checks a corrected flit without reading it again. In the
cycle the result leaves ``mrt_fdec_fix`` the queue head is the waiting flit,
and we XOR the error values that fall on bytes 0 to 3 into its received
header and update its received CRC difference (computed CRC XOR received CRC
field, kept in the queue entry) with the CRC change of every error. The CRC is
affine, so the change for error value e at byte p is a constant linear map of
e: for p below 244 the CRC of e alone at position p with a zero start, for p
from 244 to 247 the bits of e at their place in the CRC field, and zero for
the parity bytes.

The map of one byte position is fixed by a single 32-bit weight, the change
caused by bit 7 of the byte alone. Bit k changes the CRC by the weight
advanced 7 - k zero steps of the CRC register, and a zero step is a multiply
by x modulo the polynomial, so the change for e is the product of e and the
weight modulo the polynomial. Each of the four error slots looks up the
weight of its byte position in one constant table of 256 words (built by a
function at elaboration) and forms the 39-bit carry-less product with e. We
XOR the four products and the difference, then reduce the sum once, folding
each of its 7 low bits back as a fixed 32-bit column. For example, the CRC
byte at 244 has the weight 0x80, and e = 0x01 gives 0x80 advanced 7 steps,
which is 0x01, the CRC bit that bit 0 of the byte carries.

The sum and the patched header are registered, so the stage holds an 8-input
table lookup, an 8-term XOR, a 5-term XOR, the fold and a 32-bit zero test.
The corrected flit passes when the updated difference is zero, and a wrong
correction becomes a CRC failure with the usual NAK, count and log. The
corrected header goes to ``mrt_sfb`` with the commit, so the header patch is
computed in one place.

E advances in the decision cycle of a kept flit, so the next flit, four cycles
later, is already judged against the new value. The ACK we send
(``lrx_ack_seq``) moves one step per ``sfb_commit_done`` and never past E-1,
so it names only flits that are written. It is 255 after reset and after
``lrx_clear``.

For the hold of the other port's ``mrt_txs`` we compare the received header
of each undecided flit with E: the flit still arriving (from the cycle after
its beat 0), the two stages after its closing beat and every queue entry,
since a flit at E can wait behind a NOP or a duplicate that is being
corrected. A flit in the queue whose verdict was uncorrectable, or clean
with a bad CRC, no longer counts, and neither does a flit in its decision
cycle, so the registered ``lrx_hold_valid`` falls as the decision takes
effect. A flit behind another one at E is compared again once E has moved on.
Two queue entries can be at E by their headers as received (a flit corrupted
into E behind the flit at E), and the older one names the stack. Slots from
the head slot up are older than those below it, so we take the lowest holding
slot at or above the head and fall back to the lowest holding slot.
An age count from beat 0 ends the wait for a flit whose beats stop coming.
A nullified flit at E leaves E where it was, so the flit behind it is at E
too and would carry the hold on without a break. We therefore drop the hold
for the decision cycle of a nullified flit at E, which lets ``mrt_txs`` see
a hold that ended without a flit. Without that gap a neighbor that nullifies
flit after flit kept the other port from sending any NOP (tb_fwd null_idle).
The gap is tested on the header as received, like the hold itself. A
nullified flit that arrived as a NOP or with another sequence number and was
corrected into E never held the port, and it must not take the hold from a
flit at E behind it.

A NAK event sets the NAK state and, if the state was clear, raises
``lrx_nak_req``. When a decision clears the state in the cycle of an early
closing beat's NAK event, the clear comes first, so that NAK event starts a
new NAK state and raises the request. The request stays up until
``txs_nak_sent``, even if the state clears first, because ``mrt_txs`` may
already have built the header. The state clears on a kept flit or a good NOP
whose seq equals E. The state is a few flops: E, the ACK, the credit count
held for each stack, the NAK state, the replay timer and its registered limit
(a new REPLAY_TIMEOUT applies one cycle late). Event pulses for counters and
the log come one cycle after the decision.

mrt_sfb
~~~~~~~

Every received beat lands in the next slot of a ring of 8 flop slots, kept
or not, so the landing storage needs no flit identifier from ``mrt_lrx``. A
slot is four rows of 512 bits, one per beat. A row is loaded only from
``rxeb_rd_data``, through its own clock gate (32 per direction), so the
16,384 storage flops need no load mux. They hold data only and are not reset.
Kept flits get an entry from the free list, are copied into the RAM as two
beat pairs in even cycles, in decision order, and are appended to their stack
queue.

A correction is never written into the slot. At the decision the slot gets a
patch record instead: ``lrx_commit_fix_hdr`` and the four byte positions and
values of ``lrx_commit_fix_bytes`` and ``lrx_commit_fix_values``, or an empty
record for a clean flit. One select reads a beat pair (1,024 bits) of a slot
and applies its record on the way out. In pair 0 the corrected header
replaces bytes 0 to 3, and every value whose position is 4 to 255 is XORed
into its byte when the byte falls in the pair. Values at bytes 0 to 3 are
dropped when the record is written, because the corrected header already
contains them. XORing them as well would bring back the received header, the
outgoing CRC update would then be wrong and every replay of the flit would
fail the same way. For example, a flit with symbol errors at bytes 0, 2 and
100 reads back with the corrected header in bytes 0 to 3 and byte 100 XORed
with its value, and its RAM copy holds the same.

The RAM copy takes the select in even cycles and the reads of ``mrt_txs`` in
odd cycles, in step with the write and read phases of the RAM. A read of an
entry whose copy is not written yet is served from its landing slot: the
select fetches pair 0 in the accepting cycle and pair 1 two cycles later into
a 1,024-bit read word, which stands in for the RAM's read data. The RAM thus
holds the corrected flit, and ``mrt_txs`` sees a landing read exactly as a
RAM read. There is no bypass port. A flit that finds its stack queue empty is
read like any other, from its landing slot, as soon as its queue shows it.
The lookup finds only slots that are decided and not yet copied, so no read
takes a slot in its decision cycle, when the record of the slot's previous
flit is still in place.

Slots are released in ring order once the copy is written and no landing read
still has its second pair to fetch from them. A read that starts from the
landing finishes from the landing, even if the copy is written meanwhile.

An entry is not written again while a read of it is in flight, from the
request that reads pair 0 to the read of pair 1 two cycles later. Neither a
new allocation (which binds the entry to a landing slot) nor a RAM copy of
another flit may touch it in that window. The sfb does not enforce this
itself. It follows from the free timing of ``mrt_rply`` (see there), because
an entry is freed at the earliest in the cycle of its last pair's read and
allocated again at the earliest one cycle later, with its new RAM copy 2
cycles after that. ``mrt_sfb_chk`` checks the window in every run that
contains the unit. A landing read may overlap the RAM copy of its own flit,
which it does not look at, so RAM writes are held only against RAM reads.

A correction delays the copies of the flits behind it, and with back-to-back
payload flits the copies stay that much behind until a NOP or a gap lets them
catch up. Eight slots cover this with a spare. tb_sfb decides a corrected
flit 14 cycles after its closing beat, three more than the RTL, and sees at
most 7 slots in use, the one filling included.

The landing storage was the largest block of the design. In make synth the
earlier form, with a load mux on every storage flop for the beat write and
the correction patch and three slot selects of the ring (the RAM copy, the
landing read and a whole-flit bypass of 2,048 bits), came to about 184,000
cells per direction, more area than the eight RAM macros it feeds. A
synthesis of ``mrt_sfb_land`` alone with Yosys and ABC against the ASAP7 RVT
typical libraries, without the cells the flow does not use, now gives about
38,600 cells (9,200 um2), of which 17,408 are the storage flops and the read
word and 33 are clock gates. make synth, which maps the whole design, gives
45,395 and 45,211 cells (9,750 and 9,700 um2) in the two directions. The
longest path runs from the slot pointers or
the lookup through the select, the record fields and the patch into the RAM
write data or the read word. It has about 11 gate levels besides the buffers
that spread the select over 1,024 bits. Placed alone and buffered by
OpenROAD at the slow corner, it arrives after 2.15 ns, which leaves about
20 ps of the period once the 50 ps write setup of the RAM is counted. Most of
that time is wire buffering, so the path needs watching in the mrt_sfb
layout. We keep flops because landing slots in RAM entries would need a third
row of macros or fewer credits and would put a RAM read in front of every
early read (design review DR-11).

The RAM is ``mrt_ram_sp`` of 2 x SFB_DEPTH words of 1,024 bits, two words per
flit (128 x 1,024 at the default). With ``MRT_ASAP7_MACROS`` it is a grid of
fakeram7_64x256 macros, 4 columns by 2 rows at the default, padded up to whole
macros in both directions. It returns the word read in an enabled read cycle
from the next cycle on and holds it until the next read. Writes take even
cycles and reads odd cycles, so one flit goes in and one comes out every four
cycles without arbitration.

``mrt_sfb_queue`` keeps the free list, one linked-list queue per stack and the
owner stack of every entry, all in flops (SFB_DEPTH links and owners).
``mrt_sfb_credit`` counts occupied entries and outstanding credits per stack
and grants at most one credit per cycle, round robin over the stacks that are
below their reserve of four, or below their pool cap while the shared pool has
room. A keep that finds no free entry means ``mrt_lrx`` committed without
credit. It is dropped so that the accounting stays whole, and the bound
checker flags it.

mrt_rply
~~~~~~~~

The replay ring holds RPLY_DEPTH descriptors {entry, stack, seq} in flops, 16
bits each at the default (1,024 flops), and no flit data. A replay reads the
same sfb RAM. It has four pointers: write, acknowledge, send and free.
``mrt_txs`` pushes a descriptor when it chooses a new flit, which is before
the flit is on the wire. An accepted ACK moves the acknowledge pointer and the
free pointer then follows it one descriptor per cycle, pulsing
``rply_free_valid`` toward the sfb that feeds the port. A NAK, a timeout or
``txs_rewind`` moves the send pointer back to the oldest unacknowledged
descriptor, and ``mrt_txs`` pops the replay head until it reaches the newest.
An ACK that passes the send pointer pulls it up, so no freed entry is read for
a replay. The replay head is read one cycle ahead from the next send position.
Because the head is registered, an ACK that covers it in the cycle its read
issues does not stop that read. The flit goes out once more and the receiver
drops it as a duplicate, as the specification allows. The copy is whole,
because the free pointer reaches its entry 2 cycles after the ACK, in the
cycle the sfb reads the last beat pair, so the entry can be allocated again
only after the read. Stopping the read would need the ACK to pick the next
unacknowledged descriptor in its own cycle, a path from ``mrt_lrx`` into
``txs_rd_entry``, which has about 50 ps of slack. A flag that only gated the
read request was tried and dropped, because the next read then moved to the
next read phase and tb_txs saw the next flit offered 10 or 11 cycles after
the NAK, against its limit of 9.

``rply_full`` is set when the ring is full, when 127 flits are unacknowledged
or during a flush. On ``rply_flush`` (link down) the descriptors that were
already acknowledged are freed as usual and the rest are freed with
``rply_dropped``. ``rply_clear`` empties the ring at once. This unit may still
change.

mrt_txs
~~~~~~~

``mrt_txs`` has two flit buffers of four beats (4 kbit of flops). A flit is
chosen as soon as one buffer is free: the replay head first, otherwise a new
flit chosen by ``mrt_txs_drr`` among the stacks that have a queued flit and
hold a downstream credit. Every flit, new or replayed, fills its buffer
through the sfb read port. The sfb serves an entry whose RAM copy is not
written yet from its landing slot with the same timing, so a flit can be read
in the first cycle its queue shows it. Reads are spaced four cycles apart and
start only in the read phase of the sfb, so a choice can wait up to three
cycles. The choice keeps the free buffer and the round robin turn meanwhile,
and no stack behind it in turn is taken first.

Beat 0 of a read comes two cycles after the read is accepted. When the head
buffer waits for it at a flit boundary, it goes straight into the beat
register as it arrives, so the flit is offered to ``mrt_ftx`` three cycles
after its read. Behind a correction, where ``mrt_lrx`` decides the waiting
flits one per cycle, the reads of a steady stream wait at most one cycle for
the read phase, and beat 0 still arrives before the flit ahead has gone out.

The beat register in front of ``mrt_ftx`` decides what starts at a flit
boundary only when it loads the first beat: a skip set when one is due, else
the head buffer if its first beat is there, else a NOP. A flit that lands late
can therefore still claim a slot that would have carried a NOP. From the
cycle a flit is chosen, the cycles it waits for the read phase included, until
its first beat is loaded, and while a replay is pending, no NOP is started and
a skip set goes instead. A NOP holds the wire for a whole flit (4 cycles at 16
lanes, 8 at 8 lanes) and a skip set for one beat, so the chosen flit keeps
its slot, and a NOP never announces a sequence number out of order. The
header (seq, ack, NAK flag, credit field) is built as beat 0 is loaded, the
CRC delta of the old and new header is computed while beat 0 waits, and it is
XORed into the CRC field when beat 3 is loaded.

The same goes for a flit that has not been committed yet. ``mrt_lrx`` of the
other port raises ``lrx_hold_valid`` (with ``lrx_hold_stack``) while a flit
whose beat 0 it has read is still undecided and its header is a payload header
with sequence number E, a legal stack and a granted credit. Duplicates and
flits behind a gap never qualify, because their sequence number is not E. The
flag is registered, so it rises two cycles after beat 0 and falls in the cycle
after the decision, which is the cycle a kept flit shows in its queue. While
the flag is up and we could send that flit at once (downstream credit for its
stack, ``rply_full`` low, no buffer in use, no replay and nothing else to
choose), we hold the port: no NOP starts and the slot boundary takes skip sets.
A flit then waits at most one beat for its slot instead of a whole NOP. For
example, at 8 lanes a clean flit is decided 8 cycles after its beat 0, and a
NOP that left just before the hold ends before the flit's beat 0 comes back
from the sfb.

A flit that is dropped after all releases the hold at once, and NOPs start
again. To keep ACKs and credits moving when one dropped flit follows another,
we note a hold that ended without a flit, and until the next header goes out
a NOP may start despite a new hold whenever the ACK, the NAK flag or a credit
count has changed since the last header (``txs_news_q``, registered). The
skip sets of a hold reset the skip counter like any other skip set.

At 8 lanes the rule holds one cycle longer. A NOP whose first beat is on offer
is held back like a first beat under a NAK when a flit is chosen, a replay
turns pending or a hold starts in that cycle, and a skip set goes instead.
``mrt_ftx`` puts the first word of a beat on the wire only in the cycle after
it takes the beat, so the NOP has not started, and the flit is spared a whole
8-cycle slot.

The credit field names the next stack whose count changed since it was last
sent, or the next stack in turn. The skip counter counts flit beats taken and
makes a skip set due at SKIP_INTERVAL. The DRR keeps the turn on one stack for
up to its quantum of flits while it stays a candidate. Downstream credit
limits and first-transmission counts per stack are kept in ``mrt_txs_drr``.

NAK take-back: a NAK or timeout seen while a first beat is on offer holds it
back and a skip set goes instead. ``rply_replay_start`` then clears the flit
buffers, except a flit whose beats are already going out, and the replay
refills them. A new flit that was taken back was already pushed to the ring,
so it goes out again within the replay. When the hop stops, the buffers are
cleared the same way and ``txs_rewind`` makes the ring replay from the oldest
unacknowledged flit after the retrain. This unit may still change.

A first beat that ``mrt_ftx`` has taken is never taken back. At 16 lanes it
can still sit in the input or scrambler register of ``mrt_ftx`` for one or
two cycles after the NAK, before it reaches x_tx_data, and that flit goes out
whole ahead of the replay. Taking it back would need the NAK decode of
``mrt_lrx`` to reach through ``mrt_txs`` into the word select in front of the
output register of ``mrt_ftx``, two steps of scrambler history for all 16
lanes, and an undo of what the header took in ``mrt_txs`` (the announced
credit count, the cleared NAK flag, the first transmission count and the
skip count). Registering the NAK first would add a cycle to the clean
forwarding path.

The first replay read goes through the sfb read port like any read. When
the read of a new flit issued in the NAK's own cycle, the port takes the next
read 4 cycles later, so the replay read comes in t + 4 instead of t + 1.
Stopping that read would need the NAK decode in the take, the queue pop and
the ring push of the same cycle, and because the RAM writes in every other
cycle, t + 1 would still hold only half the time. The worst replays of the
transmit pipeline model (9 cycles at 16 lanes and 11 at 8) include this
case.

mrt_ftx
~~~~~~~

Every cycle a slot is chosen (idle, a training set word, an SDS or a data
slot) and carried through three registers: the slot register, the parity and
scrambler stage, and the steered output register. ``mrt_ftx_rs`` does one
Horner step of the two RS encoders per beat, so beat 3 leaves with its parity
bytes filled without holding back the flit. At 8 lanes each beat takes two
word times.

A data slot is decided late. The sequencer sends it down the pipeline
undecided, and it takes a beat from ``mrt_txs``, or becomes a skip set, in
the cycle in which ``ftx_beat_ready`` is high. At 16 lanes that is the cycle
the slot is in the slot register, and the beat goes from ``txs_beat_data``
through the RS step and the scrambler into the second stage, so a beat taken
in cycle t is on x_tx_data in cycle t+2. At 8 lanes it is the cycle the
slot's first half is in the second stage and its second half in the slot
register. The first word carries beat lanes 0 to 7 and no parity byte (the
parity of beat 3 is in lanes 14 and 15), so it goes from ``txs_beat_data``
through the scrambler and the lane steering straight into the output
register. In the same cycle the whole beat takes the RS step and the
scrambler into the second stage, from which the second word follows. A beat
taken in cycle t therefore has its first word on x_tx_data in cycle t+1 and
its second in t+2, so at both widths the beat is complete on the wire two
cycles after it is taken. Training sets, SDS and idle go through all three
registers at both widths, so the words on the wire keep their order and
spacing. The path from the beat register of ``mrt_txs`` through the RS step
and the scrambler into the second stage is the same at both widths, and at 8
lanes the path through the steering select into the output register is
added.

``mrt_ftx`` leaves idle only in odd cycles of the sfb RAM phase, from its own
copy of the phase flop on the same core reset. Training sets, SDS, skip sets
and 8-lane beats all take an even number of cycles, so at 8 lanes every beat
is taken in an even cycle. A read returns its first beat to ``mrt_txs`` in an
odd cycle and the beat is on offer from the even cycle after it, where
``ftx_beat_ready`` is high. The phase is set only on the way out of idle. A
hop that went from 16-lane data straight back into training sets would keep
the phase its last beat left, and after a degrade to 8 lanes its flits could
wait one more cycle for ``ftx_beat_ready``. ``mrt_trn`` never does so,
because every retrain passes through DETECT with the transmit mode off, and
``mrt_top_chk`` checks that 8-lane beats are taken in even cycles.

mrt_trn
~~~~~~~

The link state machine walks the hop through DETECT, LANE_TEST, CONFIG and
ALIGN into ACTIVE with TRN messages, and retrains or takes the hop down on the
triggers it watches while active. Every step has a 65,536-cycle timeout and a
failed attempt waits 4,096 cycles in DOWN. ``mrt_trn_lanes`` reduces the lane
test to the good-lane mask and builds the transmit and receive maps in three
registered steps. It pulses ``trn_lanes_capture`` only when it takes the
result of a lane test, and ``mrt_csr`` adds that test's errors to the lane
counters only then. It ignores an ``rxln_test_done`` in the cycle of its own
``trn_rx_test_start``, which can only close an earlier window. While ``rxln_rx_reset`` is high in training it holds the
receive mode at train, restarts the lane test in LANE_TEST and the deskew in
CONFIG, and in ALIGN retrains when no SDS has been seen 1,024 cycles after its
own. ``lpc_trn_sleep`` takes an ACTIVE port to LOW_POWER,
where every lane idles, and ``lpc_trn_wake`` or a TRN_DETECT held from the
neighbor starts DETECT from there with the kept flag set.

mrt_lpc
~~~~~~~

``mrt_lpc`` sits in ``mrt_top`` between the ports. LP messages reach it from
each port's ``mrt_sb`` through the training client, which ``mrt_port_glue``
shares between LP and TRN messages. Its replies go back the same way ahead
of any TRN message, so a neighbor always hears LP_WAKE before the TRN_DETECT
of the wake. It holds the first LP_REQ with a timer in units of 16 cycles and
declines it on the timeout or on a payload commit from that neighbor
(``lp_commit`` of its port). The quiet check (both ``sfb_empty``, both
``port_idle``, both ports ACTIVE) is registered once, which is safe because
a request or an answer always follows the last commit by a sideband round
trip. After the
grant it collects one answer per neighbor, treats a hop clear as an abort,
checks again and then pulses ``lpc_sleep`` to both ports or sends
LP_CANCEL. In low power it wakes both ports on LP_WAKE, CTRL.WAKE or a port
that left LOW_POWER on its own. LP_ENTER can still be waiting for its port
when a wake comes, so LP_WAKE is owed in a flag of its own and follows it.

mrt_sb
~~~~~~

``mrt_sb`` takes client messages round robin into a four-entry window,
numbers them modulo 16 and retries go-back-N on SB_NAK or after 2,048 cycles.
Received messages are accepted in sequence, delivered to the client that owns
the opcode and answered with SB_ACK or SB_NAK. Acknowledgments alternate with
data messages when both wait. ``mrt_sb_txphy`` shifts the 56-bit payload out
at clk/4 and appends the CRC-8. ``mrt_sb_rxphy`` oversamples both wires
through ``mrt_sync``.

mrt_csr
~~~~~~~

APB and the register requests of the two sidebands share one register access
per cycle, APB first, then port A, then port B. Each sideband port has a
``mrt_csr_sbq`` with a four-entry request queue that also carries ERR_RPT and
IRQ. Counters are ``mrt_csr_cnt`` instances (saturating, clear on read, an
increment in the clearing cycle counted after the clear).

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
rxeb_rd_enable       1     read side runs (trn_active), else it follows the
                           write side at the set distance
rxeb_rd_half         1     read every other cycle (8 lanes)
rxeb_overflow        1     pulse: head too old, a skip beat went out instead
rxeb_underflow       1     pulse: head too young, a skip beat went out instead
rxeb_skip_deleted    1     pulse: a skip beat was stepped over
rxeb_skip_inserted   1     pulse: a skip beat was delivered twice
rxeb_fill            5     fill estimate in half beats for the STATUS register
==================== ===== ===================================================

A flit beat with index 3 closes a flit. A skip beat never closes a flit,
whatever its index bits. mrt_fdec, mrt_lrx and the landing
storage each see exactly one flit per closing beat, in the same order, so they
need no flit identifier between them. The flit is well formed only if the
three beats before the closing beat were valid flit beats with indices 0, 1
and 2 and no skip beat came between them. mrt_lrx judges this and drops a
malformed flit like a bad one. Reading starts wherever the head is when
trn_active rises, so the first flit may be cut. mrt_lrx drops a closing beat
that comes before the first beat 0 of the active period without a NAK.

The three consumers take the stream from ``port_rx_valid``, ``port_rx_tag``
and ``port_rx_data`` of ``mrt_port``, not from ``mrt_rxeb`` directly. In
between sits the closing beat gate, which applies the rule of interface.rst
(Errors) once for all of them. A 2-bit count of the flit beats since the last
closing beat that ended a flit saturates at 3, and a closing beat ends a flit
only when it finds the count at 3. It then clears the count. A closing beat
that finds the count lower goes out with the tag ``MRT_TAG_EARLY_CLOSE``
(3'b111, a skip beat with index 3) and adds one to the count like any other
flit beat. The count is held at 3 while trn_active is low, so the first
closing beat of an active period always ends a flit. For example, after a
flit end the beats 3, 3, 3, 3 give three early closing beats and the fourth
ends a (malformed) flit, so closing beats reach the consumers at least four
beats apart and the landing ring and the pending queue of mrt_lrx fill no
faster than with well-formed flits.

The gate is combinational on the registered ``mrt_rxeb`` outputs and the
count flop, so it adds no cycle to the forwarding latency. It leaves
trn_active out of the tag path because the tag already fans out to every
landing slot. Every consumer takes 3'b111 for a skip beat (its skip bit is
set), so mrt_fdec computes no verdict and the landing storage writes nothing
for it. The value is free because ``mrt_rxeb`` only delivers skip beats with
index 0, which mrt_rxeb_chk asserts, and mrt_lrx_chk asserts the four-beat
spacing of the closing beats it sees while the hop is active.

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
rxln_test_done      1     out pulse: window of the latest start finished, results
                              below valid. A pulse in the cycle of a start belongs
                              to the window before it.
rxln_lane_good      18    out lane passed the window (aligned, consistent id, at
                              most 2 words in error)
rxln_lane_errors    198   out words in error per lane over the window, 11 bits each
rxln_deskewed       1     out data mode: mapped lanes deskewed, looking for SDS
rxln_active         1     out data mode: SDS seen, beats flowing
rxln_align_lost     1     out data mode: no skip set seen for 16,384 beats, or
                              the front end was reset
rxln_rx_reset       1     out the clk side of the front end is in reset, falling
                              a cycle after it leaves reset
=================== ===== === =====================================================

mrt_trn and the rest of the port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================== ===== === =====================================================
Signal                 Width Dir Meaning
====================== ===== === =====================================================
csr_trn_enable         1     in  CTRL.x_EN
csr_trn_retrain        1     in  pulse: CTRL.x_RETRAIN
csr_trn_err_limit      8     in  ERR_LIMIT
csr_trn_retrain_limit  4     in  RETRAIN_LIMIT
csr_trn_idle_limit     16    in  IDLE_LIMIT in flit slots
rx_detect              18    in  PHY detect, synchronized inside mrt_trn
trn_err_event          3     in  {lrx_timeout, rply_nak_rcvd, lrx_nak_sent}
trn_progress           1     in  rply_progress or lrx_commit_progress
trn_good_flit          1     in  lrx_good_flit, restarts the idle count
trn_state              4     out link state for STATUS
trn_active             1     out hop is ACTIVE: enables mrt_rxeb reads, mrt_lrx and
                                 mrt_txs
trn_width8             1     out 8-lane hop
trn_kept               1     out hop state is kept
trn_rx_lanes           18    out good receive lanes of the last lane test
trn_hop_clear          1     out pulse: clear the hop's link-layer state
trn_retrain_start      1     out pulse: a retrain starts
trn_link_down          1     out pulse: link down, flushes rply and the sfb it drains
trn_fatal              1     out pulse: link down after retrains without progress
====================== ===== === =====================================================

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
progress, sends one SDS, loads the scrambler seeds and starts taking beats
from mrt_txs. A change to 0 idles the lanes at once, a change from 0 to 1 or 2
starts the training sets or the SDS within two cycles (in an odd cycle of the
RAM phase, see mrt_ftx), and a change from 2 to 1 takes effect at the next
beat boundary with the training set starting at word 0. At 16 lanes a beat
accepted in cycle t is on x_tx_data in cycle t+2. At 8 lanes its first word is
there in cycle t+1 and its second in t+2. ftx_ts_end is high while word 7 of a
training set is on x_tx_data, and ftx_data_active while skip set or flit words
are. If no beat is offered while ftx_beat_ready is high, a skip set is sent.

A lane of mrt_rxln that has lost lock tries each bit offset for one training
set and locks when the marker appears again at the same offset eight words
later. In train mode it unlocks after two missing markers in a row, and in data
mode locked lanes stay locked. During the lane test window every word of a lane
that is not locked counts as an error, and so does a word that differs from
the expected training set word. A lane is good only if it is still locked at
the end of the window. At 8 lanes the SDS and the skip set are recognised on
their first word time. The status outputs lag the receive side by up to about
10 clk cycles. A window that is cut short runs on to its end whatever the
mode, so its done can still be in the crossing when the next start is sent.
Each window therefore keeps the start toggle that opened it and returns it
with its done, and the clk side passes on only the done of the latest start.
A start in the last word of a window ends that window with no done at all. rxln_align_lost is set by a reset of either domain and stays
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
fdec_fixable        1     nonzero syndromes in a well-formed flit, which waits
                          for its correction result
fdec_fix_valid      1     pulse, exactly 8 cycles after the verdict of every flit
                          with fdec_fixable, in verdict order
fdec_fix_bytes      32    corrected byte positions, 8 bits each, codeword 0 first,
                          unused slots 0
fdec_fix_values     32    their error values, XORed into the flit as it leaves
                          landing storage
fdec_fix_count      3     number of corrected bytes (1 to 4). 0 means the flit is
                          uncorrectable
=================== ===== =========================================================

A flit with nonzero syndromes that is not well formed gets fdec_clean and
fdec_fixable both 0, and mrt_lrx drops it as malformed.

mrt_lrx and mrt_sfb (the direction it feeds)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ===== === =====================================================
Signal                Width Dir Meaning
===================== ===== === =====================================================
lrx_commit_valid      1     out pulse: decision on the oldest landed flit, in order
lrx_commit_keep       1     out 1 commit as payload of lrx_commit_stack, 0 discard
lrx_commit_stack      2     out stack of a committed flit
lrx_commit_fix        1     out the decided flit is corrected: its landing slot
                                keeps the values and the header as a patch record
lrx_commit_fix_bytes  32    out byte positions, as fdec_fix_bytes
lrx_commit_fix_values 32    out error values, 0 in unused slots
lrx_commit_fix_hdr    32    out corrected header of the decided flit, valid with
                                lrx_commit_fix
sfb_credit_ok         NS    in  a commit of stack s in this cycle is covered by a
                                granted credit (accounts for every earlier commit)
sfb_commit_done       1     in  pulse: the oldest committed flit is written and may
                                be acknowledged
===================== ===== === =====================================================

lrx_commit_valid comes once for every closing beat that ends a flit, in
arrival order, from 2 to 11 cycles after it, even while the hop is not active
(keep is then 0), so the landing storage stays in step. It is combinational
from lrx flops, the verdict and sfb_credit_ok, so sfb_credit_ok must not
depend on lrx_commit_* in the same cycle. lrx_ack_seq shows a sfb_commit_done
of cycle t in cycle t+1.

Landing storage has 8 slots, released in arrival order. With back-to-back
flits behind corrections at most 7 slots are in use. A kept flit is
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
lrx_enable          1     in  trn_active: closing beats are decided only while set
                              and after a beat 0 seen while set
lrx_clear           1     in  trn_hop_clear: E, ACK, credit counts, NAK state to 0
cfg_replay_timeout  16    in  acting REPLAY_TIMEOUT
lrx_nak_state       1     out level: NAK state (for the low-power check)
lrx_good_flit       1     out pulse: good flit of a known type (idle trigger)
lrx_progress        1     out pulse: a payload flit was kept
lrx_commit_progress 1     out pulse: a payload flit was kept while
                              rply_outstanding was low
lrx_nak_sent        1     out txs_nak_sent delayed by one cycle
lrx_err_*           1     out crc, uncorrectable, gap, no_credit, type, stack,
                              credit, nop_seq, framing: one pulse per error
                              (framing: a too-early closing beat)
lrx_duplicate       1     out pulse: duplicate payload flit dropped
lrx_err_hdr         32    out received header (after correction) of the flit
                              behind the latest error or duplicate pulse
                              (a framing pulse leaves it)
lrx_corrected_count 3     out symbols of a corrected flit that passed the CRC,
                              one cycle after its decision, else 0
lrx_fix_lane_valid  1     out pulse: one corrected symbol, from the cycle after
                              the decision on, one per cycle
lrx_fix_lane        4     out its beat lane, (byte mod 64) / 4
=================== ===== === =====================================================

lrx_rxack_* and lrx_cr_* come out in the decision cycle. lrx_cr_valid pulses
only when the count is 1 to 127 ahead of the count mrt_lrx holds. The replay
timer counts cycles in which the hop is active, rply_outstanding is high and
rply_progress is low, and lrx_timeout pulses in the cycle after the
REPLAY_TIMEOUT-th such cycle in a row. The event pulses come one cycle after
the decision.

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
sfb_rd_data         B      out the beat of the corrected flit (old header and CRC)
=================== ====== === ====================================================

A committed flit is at the head of its queue from the cycle after its commit
decision and can be read from that cycle on, whether or not its RAM copy is
written. A read returns beats 0 to 3 on four consecutive cycles starting
SFB_RD_LAT = 2 cycles after the accepting cycle, and every read gives the
corrected flit. A read of an entry whose RAM write has not finished is served
from landing storage with the same timing. sfb_rd_ready is high in every odd
cycle, in line with the RAM's read phase, except the one in which the second
beat pair of an accepted read is fetched, so back-to-back reads are accepted
every four cycles.

sfb_clear (pulse, fresh link-up of the upstream hop) sets every credit count
and outstanding credit to 0. Occupied entries stay. sfb_flush (pulse, link
down of the downstream hop) starts a drain of the entries queued at that
moment. Each stack queue notes its length in the flush cycle, and the drain
pops those heads, one per cycle in cycles without txs_q_pop and
rply_free_valid, frees them and pulses sfb_dropped for each. A flit committed
from the flush cycle on joins its queue behind them and stays. This matters
because the replay ring frees its dropped entries first, and the credit they
return lets the upstream neighbor land new flits before the drain reaches the
queues. sfb_empty is high when every entry is free. Landing slots
awaiting a decision are not counted, because NOPs pass through them all the
time.

mrt_lrx and the mrt_txs of the other port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ====== === ====================================================
Signal              Width  Dir Meaning (at mrt_lrx)
=================== ====== === ====================================================
lrx_hold_valid      1      out level: an undecided flit whose header is a payload
                               header at E with a legal stack and a granted credit
lrx_hold_stack      2      out its stack
=================== ====== === ====================================================

Both are registered. ``mrt_port`` passes them out as ``lrx_hold_*`` and takes
the other port's pair as ``txbuf_hold_*``. The flag rises two cycles after the
flit's beat 0 is read and falls in the cycle after its decision or its verdict,
and 13 cycles after beat 0 at the latest when the rest of the flit does not
come.

mrt_sfb credits to the mrt_txs of the port that fills it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ====== === ====================================================
Signal              Width  Dir Meaning
=================== ====== === ====================================================
sfb_cr_count        NS*8   out cumulative credit count of each stack, taken by
                               mrt_txs as txs_cr_count (rxbuf_cr_count in
                               mrt_port)
cfg_pool_cap        NS*8   in  acting POOL_CAP
sfb_clear           1      in  pulse: fresh link-up of the hop that fills it
sfb_flush           1      in  pulse: link down of the hop it feeds
sfb_dropped         1      out pulse: an entry was discarded by the flush
sfb_empty           1      out every entry is free (not connected yet)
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
rply_replay_stack   2     out
rply_replay_seq     SW    out
txs_replay_pop      1     in  pulse: the replay head has been scheduled
txs_rewind          1     in  pulse: the hop stopped, replay from the oldest
rply_replay_start   1     out pulse: a NAK or timeout restarted the replay. mrt_txs
                              takes back chosen slots that mrt_ftx has not taken
rply_free_valid     1     out pulse: free entry rply_free_entry in the sfb feeding
rply_free_entry     EW    out this port
rply_clear          1     in  trn_hop_clear: ring empty, sequence numbers to 0
rply_flush          1     in  trn_link_down: free acknowledged, drop the rest
rply_dropped        1     out pulse: an entry was freed by the flush unacknowledged
rply_nak_rcvd       1     out pulse: a NAK in the window was accepted
rply_proto_err      1     out pulse: ACK or NAK outside [oldest-1, next-1]
rply_empty          1     out no descriptor held
rply_oldest_entry   EW    out entry and sequence number of the oldest
rply_oldest_seq     SW    out unacknowledged flit, for the fatal error log
=================== ===== === =====================================================

mrt_txs has a few more ports: txs_enable (trn_active), txs_clear
(trn_hop_clear), txs_width8 (trn_width8), cfg_skip_interval (13 bits),
cfg_drr_quantum (NS*8), and the pulses txs_ev_flit, txs_ev_nop and
txs_ev_replay one cycle after a header is taken. Only txs_ev_flit is counted
(FLITS_TX).

mrt_csr
~~~~~~~

mrt_csr drives the acting values on its cfg_* outputs: 0 becomes 1 for
REPLAY_TIMEOUT and for each DRR_QUANTUM byte, and each POOL_CAP byte is
limited to the pool size. The per-port outputs are cfg_a_en, cfg_b_en,
cfg_a_retrain and cfg_b_retrain (pulses). The shared ones are
cfg_skip_interval, cfg_replay_timeout, cfg_err_limit (8), cfg_retrain_limit
(4), cfg_idle_limit (16), cfg_drr_quantum, cfg_pool_cap, and the unused
cfg_lp_en, cfg_lp_timeout and cfg_wake. Status comes in as sts_x_* and events
as evt_x, evt_x_lane_add with evt_x_lane_errors (198), irq_evt (14, port A at
even bits) and err_x_valid, err_x_code, err_x_detail.

mrt_sb clients
~~~~~~~~~~~~~~

mrt_sb has one transmit and one receive message port per client. A message
port carries the 52 bits of opcode and body. mrt_sb adds the sequence number
and CRC. Clients are mrt_trn (TRN and LP), mrt_csr (REG_RD, REG_WR, REG_CPL,
ERR_RPT, IRQ) and the other port's mrt_sb (FWD). The FWD receive side has a
ready input (fwd_sb_rx_ready) from the other port's transmit side, and mrt_sb
pulses sb_err for a message with a bad CRC.

=================== ===== === =====================================================
Signal              Width Dir Meaning (per client c)
=================== ===== === =====================================================
c_sb_tx_valid       1     in  message to send
c_sb_tx_msg         52    in  {body[47:0], opcode[3:0]}
sb_c_tx_ready       1     out accepted in this cycle
sb_c_rx_valid       1     out pulse: message received, delivered once in order
sb_c_rx_msg         52    out {body, opcode}
=================== ===== === =====================================================

Clock crossings
---------------

Only the receive front end of a port and the write side of its elastic buffer
run on the port's rx_clk. Everything else, including the sideband and APB,
runs on ``clk``.

===================== =========== ====================================================
Signals               Direction   Crossing
===================== =========== ====================================================
receive beats, tags   rx to clk   mrt_rxeb flop array, written on rx_clk and read on
                                  clk behind the pointers
write pointer         rx to clk   gray code through a 2-stage mrt_sync
released slots        clk to rx   two gray counters through 2-stage mrt_sync, summed
                                  on the write side
overflow              rx to clk   toggle through mrt_sync, pulse on rxeb_overflow
trn_rx_mode, width8,  clk to rx   one mrt_cdc_bus in mrt_rxln_cross, resent back to
map, test start                   back. The test start pulse travels as a toggle
rxln_* status         rx to clk   a second mrt_cdc_bus in mrt_rxln_cross, resent back
                                  to back. The test done pulse travels as a toggle
                                  with the start toggle of its window, and the
                                  done of a window that a later start replaced
                                  is dropped
x_rx_detect           async       2-stage mrt_sync in mrt_trn
x_sb_rx_clk, data     async       mrt_sync in mrt_sb_rxphy, oversampled
===================== =========== ====================================================

The configuration is only changed by ``mrt_trn`` while the receive side is
not delivering beats, so the status lag of about ten cycles does not matter.

Ordering and flow control
-------------------------

Order is kept per stack and direction. ``mrt_lrx`` commits payload flits only
in sequence, the landing ring and the RAM copy keep decision order, each stack
queue is a FIFO, and the replay ring keeps sending order. Stacks only pass
each other at the DRR in ``mrt_txs``.

Credits. ``mrt_sfb_credit`` of sfb_ab grants credits to A's neighbor. The
counts go to ``mrt_txs`` of port A, which places them in the credit field of
its headers. When a payload flit arrives, ``mrt_lrx`` keeps it only if
``sfb_credit_ok`` is set for its stack, so the sfb always has an entry for it.
On the other side, ``mrt_txs_drr`` of port B accepts B's neighbor's credit
counts from ``lrx_cr_*`` and sends a first transmission of a stack only while
it has sent fewer than the count allows. A replayed flit takes no credit.

Acknowledgment and freeing. A kept flit is written to the RAM, then
``sfb_commit_done`` moves ``lrx_ack_seq``, and every header the port sends
carries it. On the transmit side, an ACK from the neighbor moves the
acknowledge pointer of ``mrt_rply``, the ring frees the entries into the sfb
free list, and ``mrt_sfb_credit`` can then grant the entry again upstream. An
entry is never freed before the downstream neighbor has acknowledged it.

Replay and NAK take-back. A NAK names the last good flit. ``mrt_rply`` frees up
to it and moves the send pointer back, and ``mrt_txs`` withdraws a first beat
still on offer, clears its flit buffers and refills them from the replay head
with RAM reads. A flit whose first beat ``mrt_ftx`` has taken finishes, even
where that beat has not reached the wire yet. The replay timer in ``mrt_lrx``
starts the same rewind when no ACK frees anything for REPLAY_TIMEOUT cycles.

Errors
------

A flit that fails any check is dropped in the decision cycle (keep is 0) and
raises a NAK, except a duplicate, which is dropped and acknowledged. A
malformed flit (a closing beat not preceded by beats 0, 1 and 2 without a skip
beat) gets a NAK and no counter. ``mrt_lrx`` and ``mrt_rply`` report each
error as a one-cycle pulse. ``mrt_port_glue`` maps them to the per-hop counters,
the interrupt events and one error log candidate per cycle, and ``mrt_csr``
keeps the first error while the log is empty. Lane loss and failed training
go to ``mrt_trn``, which retrains, or after RETRAIN_LIMIT retrains without
progress takes the hop down with a fatal error naming the oldest
unacknowledged entry. Link down flushes the replay ring and the stack queues
of the sfb that feeds the port, and the dropped entries are counted in
DROPPED. Flits committed toward the hop after that wait in the queues.

Resets
------

``mrt_top`` synchronizes the three resets with ``mrt_rst_sync`` (asynchronous
assertion, release after two flops): ``rst_n`` onto ``clk`` and each
``x_rx_rst_n`` onto its ``x_rx_clk``. Crossing units add their own
synchronizers so that each side is also held by the other side's reset.

=================== ===================================================================
Reset               Effect
=================== ===================================================================
rst_n               Every unit is cleared. Both sides of mrt_rxeb and of
                    mrt_rxln_cross are held, because each side also sees the core
                    reset through its own synchronizer.
x_rx_rst_n          The front end of port x and the write side of its mrt_rxeb are
                    cleared. The read side and the clk side of mrt_rxln_cross take
                    the reset through mrt_sync, so it reaches them on a clk edge
                    two or three cycles later, and the read side holds the buffer
                    empty. Beats offered to the write side in reset are not stored.
                    rxln_rx_reset tells mrt_trn, which repeats the step the reset
                    undid or, in ACTIVE, retrains the hop. Link-layer state is kept.
trn_hop_clear       Not a reset. It clears E, the ACK, the NAK state and the credit
                    counts held in mrt_lrx, the replay ring, the credits in mrt_txs
                    and, through sfb_clear, the credit counts of the sfb the port
                    fills.
=================== ===================================================================

Pipeline and latency budget
---------------------------

Counted from the receive word in which a flit's first beat is complete on every
lane, at 16 lanes with empty queues. This is the budget the stages were
designed to, not a measurement.

=========================================================== ========
Segment                                                      Cycles
=========================================================== ========
receive input register, deskew, remap, descramble, tag       4
elastic buffer at nominal fill, crossing included            5
beats 1 to 3 of the flit                                     3
syndrome and CRC final, verdict                              2
commit and slot decision                                     1
landing read phase and read of beat 0                        1 to 3
header rewrite, scramble and steer, output register          2
best case                                                    18
transmit slot alignment, overlapping the landing read        up to 3
correction path, corrected flit and flits waiting behind it  up to 9
=========================================================== ========

The landing read adds one cycle to the best case, two when the flit shows in
its queue just after a read phase, and three behind the read of a flit just
ahead. The read and the transmit slot alignment run at the same time, because
a NOP that started before the flit was chosen ends within three cycles while
the read is under way, and no NOP starts after that. For example, a flit that
shows in its queue one cycle after a NOP started is read at once or a cycle
later, and its beat 0 comes as that NOP ends.

At 8 lanes
~~~~~~~~~~

The receive rows change. The receive pipeline takes 2 cycles,
because the second word of a beat is descrambled on its way into the elastic
buffer. The elastic buffer takes about 7, because its band is one beat wide
and a beat is two cycles, so a beat is read 3 to 5.1 cycles after its write
instead of 1.5 to 2.6. Beats 1 to 3 take 6. Up to the verdict that comes to
17 cycles against 14 at 16 lanes, which is the three extra word times of
beats 1 to 3 and nothing more.

On the transmit side a NOP slot takes 8 cycles instead of 4. We count the
transmit side from the cycle of the commit decision (cycle 0) to the cycle in
which the flit's first beat is complete on x_tx_data, which at 8 lanes is the
cycle of its second word.

=========================================== ======== ========
Step                                        16 lanes 8 lanes
=========================================== ======== ========
flit in its queue, chosen                   1        1
read accepted (odd cycle of the RAM phase)  1 or 2   1 or 2
beat 0 back from the sfb                    3 or 4   3 or 4
beat 0 taken by mrt_ftx                     4 or 5   4 or 5
beat 0 complete on x_tx_data                6 or 7   6 or 7
=========================================== ======== ========

A NOP that ``mrt_ftx`` took before the flit was chosen must finish. At 16
lanes it ends while the read is under way. At 8 lanes it would run for 8
cycles, so no NOP starts while a landing flit holds the port (see mrt_txs).
A clean flit holds the port from two cycles after its beat 0, which at 8
lanes is 6 cycles before its decision, and a NOP taken just before that ends
before the flit's beat 0 is back from the sfb. The transmit side then takes 6
or 7 cycles at both widths in every slot phase. Because
``mrt_ftx`` starts in the RAM phase, the beat is taken in the cycle after it
comes back, and only the read phase decides between the two.

That cycle is not in ``mrt_txs``. The read can be accepted in cycle 1 at the
earliest, because the landing lookup finds a slot only once its decision is
registered, and only odd cycles take reads. Letting the commit reach
``mrt_txs`` in its own cycle therefore gains nothing once no NOP is in
flight. A read in the decision cycle would also need the lookup and the patch
record to bypass their registers, on the landing read path that has the least
slack of the sfb, so we did not build it.

Cut-through mode
----------------

Cut-through lets ``mrt_txs`` start a flit while it is still landing, so the
wait for the verdict and the commit overlaps the flit's own beats on the
wire. Everything upstream of the decision stays as it is. ``mrt_lrx`` still
checks and decides every flit, ``mrt_sfb`` still stores it and only then
lets the ACK go upstream, and ``mrt_rply`` still keeps it for replay. What a
cut-through adds is a tentative copy on the downstream wire that ``mrt_txs``
settles at its last beat, good when the flit was kept clean and nullified
otherwise.

The receive side is the same in both modes. ``mrt_lrx`` compares the CRC it
computes with the CRC field and with its complement in the CRC step. A
nullified flit gets no decision that touches E, the NAK state, credit or the
landing ring's commit, and its ACK, NAK and credit fields go to
``mrt_rply`` and ``mrt_txs`` exactly as those of a good NOP would.
``mrt_trn`` sends NULL_OK = 1 in every TRN_DETECT and keeps the neighbor's
bit, and ``mrt_csr`` counts NULLIFIED.

The transmit start touches three units.

========= ===============================================================
Unit      Change
========= ===============================================================
mrt_txs   start rules, a tentative slot that holds the next sequence
          number without taking it, a CRC over the beats it sends, and the
          decision at beat 3 between the header delta and the complemented
          CRC
mrt_sfb   a stream of landing rows to the read port as they are written,
          no patch record on a slot that is not decided, and a flit kept
          clean held out of its stack queue until the tentative copy is
          settled
mrt_ftx   nothing new, because a nullified flit is an ordinary flit to the
          RS encoder and the scrambler
========= ===============================================================

We never derive the nullified CRC from the received CRC field. The incoming
flit may be nullified itself, and the complement of its field with the
header delta on top is then a valid CRC for bytes the retimer dropped
(design review CT-1). ``mrt_txs`` therefore runs its own CRC over the beats
it hands to ``mrt_ftx``, zero-filled beats included.

Stream
~~~~~~

``mrt_txs`` raises ``txs_ct_want`` while the mode is on, the neighbor sent
NULL_OK, both flit buffers are empty and nothing else could use the slot (no
replay, no round robin candidate, ring not full). The next beat 0 of a payload
flit that lands in ``mrt_sfb`` then starts a stream, provided no read beat
holds the read port in the next cycle. NOPs start none, because the neighbor's
NOPs land right in front of its payload flits, and a stream that ``mrt_txs``
gives up leaves ``txs_ct_want`` low for the next beat 0. Every beat of that
flit goes to the read port in the cycle after it lands, with ``sfb_ct_valid``
in place of ``sfb_rd_valid``. The beat comes from ``rxeb_rd_data`` itself and
not from the landing rows, so the stream never passes through the patch select
and no record is applied to a slot that is not decided (CT-3). A read beat
always wins the port, and the stream beat of that cycle is lost. A beat out of
order, a skip beat or an early closing beat inside the flit marks the stream
broken, because its slot may then hold beats of two flits.

``mrt_txs`` writes the stream into its head buffer, each beat once, and
reduces every beat to a 32-bit CRC term as it arrives. From the cycle after
beat 0 it checks the start rules each cycle against the header in the buffer:
a payload flit, a downstream credit for its stack and no queued flit that the
round robin could take. Until the decision, the far receiver's hold must name
the same stack and ``sfb_ct_first`` must say that no earlier flit is
undecided. After it, ``sfb_ct_clean`` must be set. When a rule fails we drop
``txs_ct_want`` and the flit goes store-and-forward.

A stream that has not started does not keep the round robin waiting. Until
its beat 0 is loaded, or until the sfb holds its flit after a clean
decision, a flit that shows in a queue with downstream credit is chosen in
the cycle it shows, and the start rules end the stream in that same cycle.
This matters behind a correction. A corrected flit is often decided just as
the flit behind it starts a stream, so it shows in its queue while that
stream is still pending. Had the stream held the choice back until it ended
two cycles later, the beat register could have started a NOP at that flit
boundary, and the corrected flit would have waited a whole NOP behind it (4
cycles at 16 lanes, 8 at 8 lanes). Once the stream owns the slot it holds a
lock (``txs_ct_lock_q``) and nothing is chosen. The lock is a register, so
the pick path sees one flop in place of the stream state.

Start and last beat
~~~~~~~~~~~~~~~~~~~

The beat register may load beat 0 of the streamed flit two cycles after the
stream's beat 0 reached ``mrt_txs``, or three at 8 lanes when ``mrt_ftx``
would take it in the very next cycle. The receive side delivers the beats of
a flit back to back (every other cycle at 8 lanes). When the transmit side
takes them no faster, every beat is then in the buffer a cycle before it is
loaded, and the decision of a clean flit, registered in ``mrt_sfb`` one
cycle after the commit, is there when beat 3 is loaded. For example, at 16
lanes with beat 0 landing in cycle 0, the stream beat is in ``mrt_txs`` in
cycle 1, beat 0 is loaded in cycle 3 and taken in 4, beat 3 lands in 3 and is
decided in 5, and beat 3 is loaded in 6 with the verdict of cycle 5. The
header takes the next sequence number without a ring push.

A flit that lands at 8 lanes and leaves at 16 comes in at half the pace it
goes out, so we line its start up with its last beat and wait five cycles
instead of two. Its beat 3 lands in cycle 6 and is decided in 8, beat 0 is
loaded in 6 and beat 3 in 9. The start cannot come earlier without changing
the verdict at beat 3, which reads the landing of beat 3 from a register. We
chose this over leaving such flits to store-and-forward, which takes 24
cycles from arrival to first transmission in tb_fwd ct_mixed_b8 against 18
for the copy. ``mrt_top`` hands each port the other port's ``trn_width8``,
and ``mrt_txs`` registers it on entry (``trn_far_width8``), so a signal from
the other port never reaches the start path. The width only changes while a
hop retrains, when nothing lands. Synthesis has not been run on this change.

In tb_txs (make test) beat 0 of a copy is taken 4 to 6 cycles after the
flit's beat 0 lands at 16 lanes (ct_clean16), 5 to 9 at 8 lanes (ct_clean8)
and 7 from 8 lanes to 16 (ct_clean8to16). These runs require the least of
them to be exactly 4, 5 and 7. Copies above the least wait for a NOP or skip
set already under way.

While a streamed flit is on the wire no round robin choice is made, because
its lock is set from the load of beat 0, and the CRC sum over the beats loaded so far (or about to be, for beat 3) is
registered every cycle. In the cycle beat 3 is loaded the flit passes when it
was decided kept, not corrected and under its starting stack, every beat was
in the buffer in time, and no NAK, replay timeout or replay start came since
beat 0 was taken, that cycle included. The events of that cycle go from the
inputs straight into the last gate of the verdict, so they cost no cycle on
the replay or the cut-through path. A passing flit keeps the received CRC field with the
header delta, is pushed on the ring with the entry from ``sfb_ct_entry``,
spends a credit and the round robin turn as a take of its stack would, and
counts in FLITS_TX. Any other flit gets the complement of our CRC, with the
header delta that moves it from the received header to the header sent, and
changes no count. ``txs_ev_ct_good`` or ``txs_ev_ct_null`` pulses one cycle
later. A hop that stops in the middle of a copy cuts it off without an event,
as it cuts off any flit.

Held entry
~~~~~~~~~~

A kept flit of the stream is committed as usual (entry, owner, credit, RAM
copy and ``sfb_commit_done``). When its decision is clean, the same
condition that sets ``sfb_ct_clean``, ``mrt_sfb_queue`` leaves it out of its
stack queue (CT-2). ``txs_ct_want`` falls in the cycle after the last beat
decision, together with ``txs_ct_good`` for a good copy, whose entry is then
already on the ring. Otherwise the entry is pushed at the head of its queue
in that cycle, ahead of anything of its stack committed since. Nothing of
its stack committed earlier can be waiting there, because ``mrt_txs`` gives
the stream up while that queue holds a flit and the flit was the first
undecided one. The lock of ``mrt_txs`` lasts that cycle, so the push never
meets a pop. A flit that the sfb decides clean in the very cycle the stream
ends is held as well, because ``txs_ct_want`` is still high then, and it
rejoins its queue one cycle later. Such a flit is next in line and its last
beat has reached ``mrt_txs`` (or the flit is on the wire), and a stream that
ends in that state keeps the lock for the next cycle too. A stream given up
before its last beat has landed frees the choice at once. A link down of the transmit hop (``sfb_flush``) pushes a held
entry at the head at once and counts it among the flits the drain drops.
``sfb_empty`` stays low while a stream is on, so a low-power entry sees the
flit as held.

A flit kept with a correction, or by a broken stream, cannot go out good and
is queued at the tail at its commit like any other flit. We do not hold it,
because a correction may have changed its stack. For example, flit A of
stack 1 waits in its queue while stack 1 has no downstream credit, and flit
B lands with stack 0 in its header, so ``mrt_txs`` streams it with queue 0
empty. The correction of B makes it a stack 1 flit. Held and pushed at the
head after its nullified copy, B would pass A. Queued at once, it goes out
behind A. ``mrt_txs`` needs no change for this, since it sends good only
with ``sfb_ct_clean`` and that flag is exactly the hold.

Transmit signals
~~~~~~~~~~~~~~~~

=================== ====== === ====================================================
Signal              Width  Dir Meaning (at mrt_txs)
=================== ====== === ====================================================
cfg_ct_en           1      in  CT_CTRL bit of the direction this port sends
trn_nbr_null_ok     1      in  the neighbor's NULL_OK, kept by mrt_trn
trn_far_width8      1      in  the other port runs at 8 lanes (its trn_width8),
                               registered on entry
txs_ct_want         1      out level: stream the next landing flit, held until the
                               copy is settled or given up
txs_ct_good         1      out pulse with the fall of txs_ct_want: the copy went
                               out good and its entry is on the ring
sfb_ct_valid        1      in  a stream beat on sfb_rd_idx and sfb_rd_data
sfb_ct_first        1      in  no flit ahead of the streamed one is undecided
sfb_ct_decided      1      in  the streamed flit is decided (one cycle after the
                               commit)
sfb_ct_clean        1      in  it was kept, not corrected, under its starting
                               stack, and its stream is not broken, so its
                               entry is held out of its queue
sfb_ct_entry        EW     in  its entry
txs_ev_ct_good      1      out pulse one cycle after the last beat decision
txs_ev_ct_null      1      out
=================== ====== === ====================================================

CT_CTRL and the CT_GOOD and CT_NULL counters are in ``mrt_csr``. ``mrt_top``
gives AB_EN to port B and BA_EN to port A as ``cfg_ct_en``, and each port the
other port's width as ``txbuf_width8``. ``mrt_port`` passes the good and
nullified pulses of ``mrt_txs`` to the counters of its own port.

Wrappers
--------

``mrt_cdc_bus`` loads src_data on a src_valid pulse and raises src_busy until
the destination has acknowledged. A src_valid while src_busy is high is
dropped, and the bound checker flags it. dst_valid is a one-cycle pulse and
dst_data holds between pulses. Both resets must be asserted together.
``mrt_sync`` synchronizes each bit on its own, so a multi-bit value through it
must be gray coded or held stable. ``mrt_rst_sync`` asserts asynchronously and
releases on the second rising edge. ``mrt_ram_sp`` is described under mrt_sfb,
and ``mrt_clkgate`` is the clock gate of the landing rows. With
``MRT_ASAP7_MACROS`` it is the library cell ICGx1_ASAP7_75t_R, whose latch
holds the enable while the clock is high. Otherwise it is a latch that is
transparent while the clock is low, the same behaviour, and make elab allows
that one latch and no other. An earlier model took the enable with a flop on
the falling edge instead. It gave a pulse, and a landing row write, after an
enable that fell in the low phase, which an asynchronous receive reset of the
elastic buffer's read side does (tb_fwd retrain_rx_reset_a and
retrain_rx_reset_b caught it, and tb_wrappers now checks that case). OpenSTA
times the gated clocks through the cell, so syn/constraints.sdc needs nothing
for them.
