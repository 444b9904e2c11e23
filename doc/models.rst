Protocol models
===============

We check the hop protocol and the transmit pipeline with two Murphi models
before the link-layer RTL is written. Both run in rumur and are built by
``make model``, outside CI. What they found, and what we had to decide to
write them, is listed at the end, so it can go into the specification and
the directed tests.

Hop protocol model
------------------

``dv/model/mrt_hop.m`` is a message-level model of both hops. Neighbor A
talks to retimer port A, retimer port B talks to neighbor B, and the two
retimer ports are joined by one store-and-forward buffer per direction. Every
end runs the same link rules (go-back-N replay, cumulative ACK, one NAK per
gap, cumulative per-stack credits), so the neighbors are ordinary link
partners. Each direction of each hop is a bounded FIFO of flits. A flit at
the head of a channel can arrive good, arrive bad (its header is not read) or
be lost, and a receiver can also see noise on an empty channel as a bad
flit. A retrain flushes both channels of one hop and keeps the link state,
while the other hop keeps running. A core reset of a neighbor clears that
neighbor, and the next training of the hop is fresh. Low-power entry runs
over reliable sideband mailboxes.

The sizes are the smallest at which requests collide.

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - ``SEQ_MOD``
     - 8
     - 3-bit sequence numbers and credit counts
   * - ``WINDOW``
     - 3
     - most unacknowledged payload flits per sender (127 at 8 bits)
   * - ``STACKS``
     - 1 or 2
     - stacks (``TAGS`` must equal the larger of ``TAGS_AB`` and ``TAGS_BA``)
   * - ``RESERVED``, ``POOL``, ``POOL_CAP``
     - 1, 1, 1
     - sfb entries reserved per stack, shared pool, pool share per stack
   * - ``NEIGHBOR_BUFFER``
     - 1
     - credits each neighbor grants per stack
   * - ``CHANNEL_DEPTH``
     - 1
     - flits in flight per hop and direction
   * - ``TAGS_AB``, ``TAGS_BA``
     - 0 or 1
     - tagged payload flits per stack and direction
   * - ``MAX_FAULTS``
     - 0 or 1
     - bad flits, lost flits, noise and retrains together
   * - ``MAX_RESETS``
     - 0 or 1
     - neighbor core resets
   * - ``MAX_REQUESTS``
     - 0 or 1
     - low-power requests per neighbor

The model checks these properties.

.. list-table::
   :header-rows: 1

   * - property
     - kind
   * - Per stack and direction, a flit is delivered at most once and in order,
       and a flit is skipped only if it crossed a link down.
     - assertion at delivery
   * - Every flit that did not cross a link down is delivered (from every
       reachable state a state with all traffic delivered is reachable).
     - liveness
   * - The NAK state of every receiver clears again.
     - liveness
   * - A retimer port never owns more than ``RESERVED + POOL_CAP`` entries of
       a stack or more than ``POOL`` pool entries, where owned is held in the
       sfb plus granted and not yet used.
     - invariant
   * - A sender's credit limit never passes the receiver's grant count, and it
       never uses a credit it was not granted. A payload flit never arrives
       without credit.
     - invariant, assertion
   * - A sender never has more than ``WINDOW`` flits unacknowledged.
     - invariant
   * - An ACK or NAK is always inside the window, a credit count is never
       older than the one held, and a NOP never announces a sequence number
       that is already committed.
     - assertion
   * - The retimer never enters low power while it holds a flit in an sfb or
       a replay ring or has a NAK outstanding.
     - invariant
   * - A low-power message that the receiving state does not expect is an
       error.
     - assertion
   * - Low power is reached with A asking first and with B asking first.
     - cover

A NOP is sent only into an empty channel and only when its arrival would
change something at the peer. A NOP that changes nothing is a stutter, and
leaving these out keeps the state count down. The replay timer may expire at
any time while something is unacknowledged and nothing is in flight on the
hop, which is what a timer limit longer than the round trip gives. Which
stack's count a flit carries is chosen freely, so every credit return policy
is covered.

One run of every feature together does not fit in five minutes, so
``make model`` runs the hop model in four configurations. Each one is the
file with a few constants changed, and ``hop_faults`` is the file as it
stands.

.. list-table::
   :header-rows: 1

   * - run
     - stacks
     - payload flits per stack
     - faults, resets, requests
     - states
   * - ``hop_faults``
     - 1
     - one each way
     - 1, 0, 0
     - 847,520
   * - ``hop_reset``
     - 1
     - one each way
     - 0, 1, 0
     - 237,310
   * - ``hop_power``
     - 1
     - one from A to B
     - 0, 0, 1
     - 227,440
   * - ``hop_stacks``
     - 2
     - none
     - 0, 0, 0
     - 92,416

The model leaves out the following.

- Faults, resets and low power are never combined in one run, and a run has
  at most one fault or one reset.
- Two stacks run only without payload traffic, so they check credit grants,
  credit returns and pool sharing but not the pool under load or order
  between stacks. A run with one payload flit per stack from A to B and no
  faults covered 7.9 million states in five minutes without an error, but
  did not finish. Pool sharing under load and per
  stack order are left to the sfb proofs and the testbench.
- The retimer's own reset (rst_n) and a neighbor reset during a low-power
  handshake are not modelled.
- The sideband is reliable and in order, so its own retry is not modelled.
- Neighbors consume delivered flits at once, so a neighbor never holds back
  credit. A stack stalled by its downstream neighbor is left to the
  testbench.
- The deficit round robin is replaced by a free choice among eligible
  stacks, and the retrain and NAK thresholds are not modelled.

Transmit pipeline model
-----------------------

``dv/model/mrt_txpipe.m`` is a cycle-level model of one transmit port. Each
rule firing is one clock cycle, and its parameters are that cycle's inputs
(ACK or NAK and its value, a queued flit or a bypass flit on offer, the skip
interval expiring, and whether the receiver loses the flit that starts). The
pipeline is modelled as it is planned.

- A slot decision issues a RAM read of the flit's sfb entry. The data is
  staged three cycles later and then enters the three-cycle output pipeline,
  so a flit chosen in cycle t can start on the wire in cycle t + 6.
- An unclaimed slot stays a NOP candidate until three cycles before its
  boundary. A bypass flit from landing storage can claim it up to that point.
- A flit takes 4 cycles at 16 lanes and 8 cycles at 8 lanes. A skip set takes
  1 and 2 cycles. Skip sets go only at flit boundaries, and a due interval
  skip goes ahead of the launched flit.
- A NAK accepted in cycle t takes back every slot whose first beat has not
  reached the wire (the launched unit, the staged flit and the RAM read in
  flight). The ring is rewound in cycle t + 1 and the first replay read
  issues in the same cycle.
- A boundary that finds nothing ready sends an extra skip set. While a replay
  read is in flight no NOP is launched, so the gap is filled with skip sets.
- ACKs free entries while new flits are chosen. An ACK in cycle t is applied
  before the slot decision of cycle t, and a replay pointer behind the
  oldest unacknowledged flit moves up to it.

Sequence numbers are 3 bits with at most 3 flits unacknowledged, and both
lane modes are start states. The skip interval may expire at most once in 16
cycles, which is far shorter than the real interval of 256 beats or more. The model checks three properties. The first
beat of the replayed flit reaches the wire within 12 cycles of the cycle the
NAK is accepted, for a NAK at every cycle offset. Within one pass (from one
NAK to the next) the wire never repeats a flit and skips only flits that are
already acknowledged. A slot decision never picks an entry that is already
freed.

The worst case is 8 cycles at 16 lanes and 10 cycles at 8 lanes, both found
by lowering the bound until the model fails. The 12-cycle bound holds at both
widths with the pipeline as planned. The run visits 501,882 states.

Running the models
------------------

``make model`` builds every run with rumur, compiles the C it writes with
``-O2 -mcx16`` and runs it. A run fails on any assertion, invariant,
liveness or cover error. Deadlock detection is off, because the end state
with all traffic delivered has no enabled rule, and the liveness property
takes its place.

.. list-table::
   :header-rows: 1

   * - run
     - time on 8 shared cores
   * - ``txpipe``
     - 22 s
   * - ``hop_faults``
     - 60 s
   * - ``hop_reset``
     - 13 s
   * - ``hop_power``
     - 12 s
   * - ``hop_stacks``
     - 4 s

Decisions
---------

Each rule below was needed to write the models and is ready to go into the
specification.

#. A NOP carries in its sequence field the number of the next new payload
   flit. A good NOP whose sequence field equals the expected number clears
   the NAK state. A NOP whose sequence field is 128 to 255 behind the expected
   number is a protocol error.
#. The NAK flag goes out on the next flit the receiver sends, payload or NOP,
   and its ACK field holds the expected number minus one at the time it is
   sent.
#. A credit count is taken when it is 1 to 127 ahead of the count held for
   that stack. An equal count carries no news, and an older count is a
   protocol error. The modulus of 256 is sound because a stack never owns
   more than 127 entries of one sfb.
#. Reserved entries are granted as soon as they are free. Pool entries may be
   granted to any stack under its cap.
#. The replay timer limit must be longer than the hop's round trip, so the
   timer does not expire while the ACK for the oldest flit is in flight.
#. A retrain loses every flit in flight on the hop and keeps the sequence
   numbers, replay rings, credit counters and NAK state of both ends. Both
   ends then replay from their oldest unacknowledged flit.
#. When either end of a hop reports at training that it kept no state, both
   ends set their sequence numbers, expected numbers and credit counts for
   that hop to 0, empty the replay ring, clear the NAK state and report link
   down. The retimer discards every flit queued toward that hop, whether sent
   or not, counts them and frees their entries, so their credits are granted
   again on the other hop. Flits that came from that hop and wait in the
   other sfb are still forwarded, because they were acknowledged.
#. Delivery is exactly once and in order per stack and direction for every
   flit that did not cross a link down. A flit that was unacknowledged at its
   sender, or queued in the retimer toward a hop, when that hop went down may
   be lost. It is never delivered twice, and a later flit of its stack never
   overtakes it.
#. The first low-power request is held pending. It is declined when a new
   payload flit from the requester is committed, or when the pending timeout
   expires. When the second neighbor asks, both are granted if both sfbs and
   both replay rings are empty, no NAK state is set on either port and both
   hops are active. Otherwise both are declined.
#. A neighbor that receives LP_GRANT answers LP_CONFIRM if it has sent no
   payload flit since its request and has no unacknowledged flit. Otherwise
   it answers LP_ABORT.
#. The retimer waits for both answers. It enters low power only if both
   confirmed and the empty check of rule 9 passes again, and otherwise sends
   LP_CANCEL to both. Because LP_CANCEL goes out only after both answers, no
   answer arrives after it.
#. On low-power entry both hops go idle and every flit in flight is dropped.
   A wake retrains both hops with their state kept.
#. A NAK accepted in cycle t takes back every chosen slot whose first beat is
   not on the wire, including one in the output pipeline. The first replay
   read issues in cycle t + 1. A slot boundary with nothing ready sends an
   extra skip set, and the skip pattern is chosen at the boundary itself, so
   it needs no lead time. No NOP is launched while a replay read is in
   flight.
#. An ACK or NAK accepted in cycle t is applied before the slot decision of
   cycle t.

Counterexamples as directed tests
---------------------------------

Each case below is a trace the models produced, either at the worst case of
a bound or after one rule was taken out to see that the model catches it.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected
   * - Replay worst case at 8 lanes
     - A flit started on the wire 2 cycles before the NAK is accepted, and
       the skip interval expires so that a skip set is due at the boundary
       8 cycles after the NAK.
     - The boundary 6 cycles after the NAK sends an extra skip set, the
       interval skip goes at 8, and the first beat of the replayed flit is on
       the wire 10 cycles after the NAK.
   * - Replay worst case at 16 lanes
     - The NAK (naming the flit before the oldest) is accepted while the port
       sends skip sets waiting for a read, and the skip interval is due at the
       boundary 7 cycles after the NAK.
     - The first beat of the replayed flit is on the wire 8 cycles after the
       NAK.
   * - ACK during a replay (the model fails when the replay pointer is not
       moved up to the oldest unacknowledged flit)
     - Flits n+1 and n+2 are sent back to back, and a late NAK(n) is
       accepted in the cycle n+2 starts on the wire. After the replay read
       of n+1 has issued, an ACK for n+2 is accepted.
     - No RAM read is issued for the freed entry of n+2. The wire carries
       n+1 (already read) and then the next new flit, and no flit is sent
       twice in the pass.
   * - Corrupted NOP on an idle hop (the model fails when a good NOP does not
       clear the NAK state)
     - Every flit toward the retimer is committed and acknowledged, then a
       NOP toward the retimer fails its CRC.
     - One NAK goes out, the next good NOP clears the NAK state, a
       low-power request from both neighbors is granted, and a payload flit
       lost after wake gets a fresh NAK.
   * - Flit in flight at the low-power grant (the model fails without the
       second empty check)
     - Neighbor A sends a payload flit and then asks for low power, and B
       asks. The grant goes out while the flit is still in flight. The flit
       is committed and acknowledged, and A then answers LP_CONFIRM.
     - The retimer sees the flit in sfb_ab at the second check, sends
       LP_CANCEL to both and forwards the flit. It never drives electrical
       idle while the flit is held.

The ACK during a replay runs as tb_txs ack_in_replay16 and ack_in_replay8. A
late NAK there names the sender's oldest flit while the receiver model
already holds newer ones, and the ACK follows 3 or 4 cycles later. The run
fails if no ACK passes the replay position, and the testbench fails any read
of a freed entry. The corrupted NOP on an idle hop runs as tb_lrx idle_nak at
the unit and, with the low-power step and the lost flit after the wake, as
tb_fwd lp_nop. The flit in flight at the grant runs as tb_fwd
lp_flit_at_grant, in the changed form given in the known issues.

The two replay worst cases run in tb_txs, each also at the other width. The
testbench learns the spacing of the interval skip sets in a warm-up of 3,000
cycles and then places NAKs that name the flit before the oldest, so every
unacknowledged flit goes again. In replay_worst8 and replay_worst16_busy
(case 1) the port is busy with payload, and the NAK is accepted 0 to 7 cycles
(0 to 3 at 16 lanes) after a flit reached the wire (the offset), in the last,
second-last or third-last flit slot before the interval skip set (slot 0, 1
or 2). The interval is then due at the first or second boundary after the
NAK, or not at all. In
replay_worst16 and replay_worst8_read (case 2) one flit is queued into an idle
port without the bypass, at each cycle offset into a NOP slot in turn, and the
NAK is accepted 0 to 3 cycles after the first skip set that the port sends
while the flit is read. Every slot and offset gets at least three NAKs. A run
fails if a replayed flit reaches the wire more than 12 cycles after the NAK's
acceptance or if a slot and offset is never reached, and it prints the trace
of the worst NAK of each. Delays are counted to the cycle in which the
replayed first beat is complete on the wire, 3 cycles after mrt_ftx takes it
at 16 lanes and 2 at 8 lanes (its second word).

.. list-table::
   :header-rows: 1

   * - run
     - lanes
     - NAK placed against
     - worst replay (cycles)
     - model worst
   * - ``replay_worst8``
     - 8
     - a flit on the wire
     - 11
     - 10
   * - ``replay_worst8_read``
     - 8
     - skip sets during a read
     - 9
     - 10
   * - ``replay_worst16``
     - 16
     - skip sets during a read
     - 8
     - 8
   * - ``replay_worst16_busy``
     - 16
     - a flit on the wire
     - 10
     - 8

Every case holds the 12-cycle bound. With a flit on the wire the RTL is 1
cycle slower than the model at 8 lanes and 2 at 16 lanes. In the worst trace
at 8 lanes (slot 1, offset 7) a flit whose first beat reaches the wire a cycle
after the NAK still goes out, where the model takes back a unit in its output
pipeline (decision 13). It runs from 1 to 9, the interval skip set follows at
9 and the replay at 11. The model keeps 3 cycles of mrt_ftx at both widths,
one more than the RTL takes at 8 lanes. The worst trace at 16 lanes (slot 0, offset 2) has no such flit. The
interval skip set goes at 2 and skip sets follow until the replay at 10, so
there the replay read itself comes later than in the model, which issues it
in the cycle after the NAK. The sfb stub of tb_txs takes a read at most every
4 cycles, and we have not checked whether that is the cause.

The exact traces of the model do not occur in the RTL. There the interval does
not fall due while the port sends skip sets, so an extra skip set is never
followed by an interval one. With the model's 8-lane stimulus (slot 1, offset
2) the port sends one skip set at 6 and the replayed flit at 8. At the ports
of mrt_top the replay bound of 26 and 32 cycles is still held only by the NAK
checks of the tb_fwd runs.
