Protocol models
===============

We check the hop protocol and the transmit pipeline of a port with two
Murphi models. Both run in rumur and are built by ``make model``, outside
CI. The hop model was written before the link-layer RTL, and the transmit
pipeline model follows the RTL cycle for cycle. What they found, and what we
had to decide to write them, is listed at the end, so it can go into the
specification and the directed tests.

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

Any end may nullify a flit it sends, a NOP or a payload flit, new or
replayed. The sender then keeps its sequence number, credit and ring as they
were, and the receiver takes only the ACK, NAK and credit fields, as from a
NOP. With cut-through on for a direction, the retimer port that sends it can
start a copy of the flit at the head of the upstream hop's channel. The copy
sits in the downstream channel with the next sequence number and cannot be
received until its last beat. The retimer's verdict on the upstream flit is
kept when the flit is committed, and dropped when it leaves its channel in
any other way (bad, lost, a duplicate, nullified or flushed by a retrain).
The last beat is a rule of its own. The copy goes good only if the flit was
kept, no NAK reached the port since the start, and the copy is still in its
channel. It then takes the sequence number, a credit and a ring slot, and
the kept flit counts as sent from its stack queue. Otherwise it goes out
nullified, and a kept flit stays at the head of its queue. A kept flit may
also be nullified when nothing went wrong, which stands for a corrected flit
or a beat that came late.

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
     - 1 or 2
     - credits each neighbor grants per stack
   * - ``CHANNEL_DEPTH``
     - 1
     - flits in flight per hop and direction
   * - ``TAGS_AB``, ``TAGS_BA``
     - 0 to 2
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
   * - ``MAX_NULLS``
     - 0 or 1
     - flits that any end nullifies of its own choice (cut-through copies
       are not counted)
   * - ``CUT_THROUGH``
     - 0 to 3
     - cut-through on per direction, bit 0 for A to B and bit 1 for B to A
       as in CT_CTRL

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
   * - A neighbor delivers only flits that the retimer sent good, and the
       retimer commits only flits that a neighbor sent good. A nullified
       flit is never committed or delivered.
     - invariant, assertion
   * - With at most one fault, a receiver in NAK state still has its NAK to
       send or in flight, or the sender has taken it and its replay covers
       the expected flit, or that flit is on its way. A NAK carried by a
       nullified flit counts.
     - invariant
   * - A good cut-through copy is the head of its stack queue and has a ring
       slot and a credit.
     - assertion
   * - A NAK rides in a nullified flit, a copy goes good, a kept flit goes
       nullified and then from its queue, a copy of a dropped flit goes out,
       and a NAK arrives while a copy is on the wire, in every run where the
       features allow it.
     - cover

A NOP is sent only into an empty channel and only when its arrival would
change something at the peer. A NOP that changes nothing is a stutter, and
leaving these out keeps the state count down. The replay timer may expire at
any time while something is unacknowledged and nothing is in flight on the
hop, which is what a timer limit longer than the round trip gives. Which
stack's count a flit carries is chosen freely, so every credit return policy
is covered.

One run of every feature together does not fit in five minutes, so
``make model`` runs the hop model in nine configurations. Each one is the
file with a few constants changed, and ``hop_faults`` is the file as it
stands. The states are those of ``make model``, and its run times are under
Running the models.

.. list-table::
   :header-rows: 1

   * - run
     - stacks
     - payload flits per stack
     - faults, resets, requests
     - nullified, cut-through
     - states
   * - ``hop_faults``
     - 1
     - one each way
     - 1, 0, 0
     - 0, off
     - 847,520
   * - ``hop_reset``
     - 1
     - one each way
     - 0, 1, 0
     - 0, off
     - 271,610
   * - ``hop_power``
     - 1
     - one from A to B
     - 0, 0, 1
     - 0, off
     - 227,440
   * - ``hop_stacks``
     - 2
     - none
     - 0, 0, 0
     - 0, off
     - 92,416
   * - ``hop_null``
     - 1
     - one from A to B
     - 1, 0, 0
     - 1, off
     - 247,856
   * - ``hop_cut``
     - 1
     - two from A to B, 2 credits at neighbor B
     - 1, 0, 0
     - 1, A to B
     - 1,412,798
   * - ``hop_cut_ba``
     - 1
     - one each way
     - 1, 0, 0
     - 0, B to A
     - 1,722,247
   * - ``hop_cut_reset``
     - 1
     - one each way
     - 0, 1, 0
     - 0, both
     - 920,546
   * - ``hop_cut_power``
     - 1
     - one from A to B
     - 0, 0, 1
     - 0, A to B
     - 322,666

``hop_cut`` needs two flits and two credits at the neighbor, because only
then can the neighbor NAK an earlier flit while a copy is on the wire. With
one credit the copy can start only after the neighbor has taken the flit
before it.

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
- Every end accepts nullified flits, so NULL_OK is not modelled. A neighbor
  that sent NULL_OK = 0 is left to the testbench.
- Nullified flits of an end's own choice run with traffic from A to B only,
  and cut-through runs with them only from A to B. A copy of ``hop_null``
  with one flit each way, run by hand on 2 threads, passed with 3,668,408
  states in 317 s, so it is too slow for ``make model``.
- Only one copy per direction is on the wire at a time, and the downstream
  channel holds one flit, so the port chooses nothing else before the
  copy's last beat. The hold-back of a kept flit out of its stack queue is
  therefore not checked here. Taking it out of the model fails no run. The
  transmit pipeline model checks that no flit is chosen while a flit kept
  clean is held out of its queue, and the rest is left to the testbench.
- A header error that changes the stack ID is not modelled. A corrected
  flit and a late beat are both the free choice to nullify a kept flit.

Transmit pipeline model
-----------------------

``dv/model/mrt_txpipe.m`` is a cycle-level model of one transmit port with
the timing of ``mrt_txs``, ``mrt_rply`` and ``mrt_ftx``. Each rule firing is
one clock cycle, and its parameters are that cycle's inputs: an ACK or NAK
and its value, a flit with credit showing in a stack queue, the skip interval
falling due, the receiver losing the flit that starts, and the far receiver
holding a landing flit for the port. The model keeps
every register that decides when ``mrt_ftx`` takes a beat, and it leaves out
flit data, headers, stacks and credits.

The port works as in the RTL.

- The sfb takes a read only in odd cycles of its RAM phase, and ``mrt_txs``
  issues reads at least 4 cycles apart. A flit is chosen (the replay head
  first, else a new flit) when a buffer is free and a read can go, and its
  read issues in the same cycle.
- Beat 0 of a read reaches ``mrt_txs`` 2 cycles after the read. When the
  head buffer waits for it, it goes straight into the beat register and is
  on offer in the next cycle.
- Until ``mrt_ftx`` takes a first beat, the beat register decides again in
  every cycle what starts: a skip set if the interval is due, else the head
  flit if its beat 0 is there, else a NOP if no flit is chosen, read or
  queued and no replay is pending, else a skip set.
- ``mrt_ftx`` takes a beat in every cycle at 16 lanes and in every second
  cycle at 8 lanes. A flit is 4 beats and a skip set is one. A beat taken in
  cycle t is complete on x_tx_data in t + 2 at both widths (``WIRE_CYCLES``),
  at 8 lanes with its second word.
- At 8 lanes a NOP whose first beat is on offer is held back, and a skip set
  goes instead, once a flit is chosen or a replay is pending.
- While the far receiver holds a landing flit for the port
  (``lrx_hold_valid``) and the ring is not full, no NOP starts where one
  otherwise would, and skip sets go instead. ``mrt_txs`` lets one NOP through
  after a hold that ended without a flit when the ACK, NAK or credit fields
  have news. The model leaves that exception out.

A NAK accepted in cycle t holds back a first beat on offer in t or t + 1, and
a skip set goes instead. In t + 1 the replay starts. Both flit buffers are
cleared and reads in flight are dropped, except for a flit whose beats 1 and
2 are going out, which finishes. Beats that ``mrt_ftx`` has already taken go
out too. The first replay read issues in t + 1, or later if the read port is
not free. An ACK that passes the replay position pulls it up, but a flit that
was read before its ACK still goes out, and the receiver drops it. The ring
is full at 3 unacknowledged flits, as ``mrt_rply`` is at a SEQ_W of 3, and
takes an ACK into that flag one cycle late.

At 8 lanes the cycles in which ``mrt_ftx`` takes a beat are either the read
cycles or the cycles between them, depending on the cycle in which training
started, so the model has a start state for each besides the one at 16 lanes.
The skip interval may fall due at any flit beat 8 or more beats after the
last skip set (SKIP_GAP), which takes in every interval the specification
allows. Every skip set restarts the count, one sent while a read is awaited
as well. To keep the state count down, buffer 0 is always the head and
sequence numbers count from the oldest unacknowledged flit.

The model checks these properties.

.. list-table::
   :header-rows: 1

   * - property
     - kind
   * - The first beat of the replayed flit is complete on x_tx_data within 12
       cycles of the cycle in which the NAK is accepted.
     - assertion, invariant
   * - The worst replay is exactly ``WORST_16`` (9) cycles at 16 lanes and
       ``WORST_8`` (11) at 8 lanes, in both 8-lane phases.
     - assertion, cover
   * - Within one pass (from one NAK to the next) no unacknowledged flit goes
       out twice or is skipped.
     - assertion
   * - A replay read never picks an entry acknowledged before its cycle, and
       beat 0 never lands in a free buffer.
     - assertion
   * - The receiver never holds a flit that the sender has not sent.
     - invariant

The worst case is checked from both sides, so ``make model`` fails when a
change to the RTL and the model moves it, and the figures here then need
updating. Run ``txpipe`` gives 9 cycles at 16 lanes and 11 at 8 lanes and
visits 92,102 states. Against the 12-cycle bound of the specification that
leaves 3 cycles of margin at 16 lanes and 1 at 8 lanes. The 16-lane figure
was 10 while ``mrt_ftx`` took a 16-lane beat through three registers. The
shorter pipeline moves no take, so the states and the 8-lane figure did not
change. Before the far receiver's hold was in the model it visited 91,937,
and we also ran it then with the interval falling due 1, 4 and 16 beats after
a skip set, and with 4-bit sequence numbers and 7 flits unacknowledged
(986,368 states in 208 s). The worst cases stayed the same. Those variants
were not run again with the hold or the shorter pipeline.

At 8 lanes the worst case comes in both phases from a flit whose first beat
``mrt_ftx`` took in the cycle before the NAK. Counted from the NAK's cycle
(0), the flit is on the wire from 1 to 9. The replay read issues in cycle 1
or 2, and the replayed flit is in the beat register before that flit ends.
The interval falls due with the flit's last beat, though, so the register
puts the interval skip set in its place, complete at 9, and the replayed
flit follows, complete at 11. The model also reaches 11 with a NOP on the
wire and a new flit read in cycle 0, which holds the replay read back to
cycle 4.

At 16 lanes the worst case comes when the read of a new flit issues in the
NAK's cycle. The read port takes no read before cycle 4, beat 0 of the
replayed flit arrives in cycle 6 and goes straight into the beat register,
and ``mrt_ftx`` takes it in 7, so it is complete in 9. The new flit was
already pushed to the ring, so it goes out within the replay.

Tentative flit
~~~~~~~~~~~~~~

With ``CUT_THROUGH`` at 1 (run ``txpipe_ct``) the model has the tentative
flit of cut-through mode as ``mrt_txs`` builds it. One more input per cycle
says that the sfb starts a stream with a landing beat 0, that it decides the
streamed flit (clean, corrected or dropped), or that a later beat of the
stream does not reach us, beat 3 apart from beats 1 and 2. It may be lost to
a read beat on the read port or come too late. Together with the far receiver's hold, these are the inputs
that ``mrt_sfb`` and ``mrt_lrx`` give ``mrt_txs``.

- We raise ``txs_ct_want`` a cycle after the slot is free (no flit chosen or
  in a buffer, no replay, nothing queued) and the ring has a free slot. The
  sfb then streams the next flit that starts landing, and its beat 0 reaches
  us a cycle later, when the slot must still be free.
- From the cycle after, the flit is a candidate while no replay is pending,
  the ring has a free slot, nothing is queued, and the far receiver holds it
  or, once it is decided, it was decided clean. When that fails the stream
  is given up.
- A candidate starts at the first slot boundary at which nothing else is
  ready, once beat 0 has been with us for 2 cycles, or 3 when ``mrt_ftx``
  would take it in the next cycle at 8 lanes. It takes the next sequence
  number without a ring push. Until then no NOP starts and skip sets go
  instead, which lines the start up.
- A NAK while the first beat is on offer takes it back like any first beat,
  and the replay start in the next cycle gives the stream up. From the take
  on the flit holds the head buffer, and a NAK or replay start spoils it.
  A lost beat spoils it at any time.
- Loading beat 3 settles the flit. A clean flit that is not spoiled is good
  and is pushed on the ring as if it had been read from the queue. Any
  other flit, also one still undecided, changes nothing. A kept one (clean
  or corrected) joins its queue at the head when the stream ends. It shows
  there two cycles after the end, and the next read takes it.
- The stream locks the choice of a new flit once it owns the slot, from the
  cycle after its first beat is loaded or its flit shows decided clean. The
  lock lasts until the stream ends. It lasts one cycle longer when a flit
  held clean goes back to its queue, and also after an end without a
  decision once beat 3 is with us or the flit is on the wire, because the
  sfb may decide the flit clean and hold it in that very cycle. So no read
  meets the push at the head. Before the lock a flit that shows in its queue
  is chosen at once and the stream gives way. A NAK still starts a replay
  under the lock.

The sfb decides the streamed flit once its beat 3 is with us, 4 cycles after
beat 0 at 16 lanes and 7 at 8 lanes, or later, and before any later flit
commits. A decision may come at any time from then on while the stream is
on. One that comes after the last beat finds the stream given up, and the
flit then simply joins its queue. Flits commit one per cycle and show in
their queue a cycle later, like the decision of the streamed flit, so no
other flit shows in the first cycle of that decision. An earlier flit that
commits as the stream starts shows in its queue in the first cycle the
stream waits and never later, because ``sfb_ct_first`` gives the stream up
until that flit is decided. This is the case in which the stream gives way.
For example, at 16 lanes a corrected flit commits in the cycle the next
flit enters as a stream. The corrected flit shows in its queue in the next
cycle, the round robin picks it there, and the stream ends.

We count a NAK accepted in the cycle that loads beat 3 before the verdict,
as the specification has a NAK applied before the slot decision of its
cycle, and ``mrt_txs`` does the same.

The model follows where the sfb entry of the kept flit is (held, on its way
back to its queue, queued or sent) and checks these properties on top of
those above, which hold with a tentative flit on the wire too.

.. list-table::
   :header-rows: 1

   * - property
     - kind
   * - A kept flit is sent good at most once, either as the tentative flit
       or from its queue, and a start never finds a kept flit still waiting
       in the queue.
     - assertion
   * - A good tentative flit still has the next sequence number and a free
       ring slot at its last beat.
     - assertion
   * - No flit is chosen while a flit kept clean is held out of its queue or
       on its way back to the head, so none passes it in its stack.
     - assertion
   * - A good tentative flit goes out in sequence order within its pass,
       like any other flit.
     - assertion
   * - The first beat of a tentative flit is taken at least 3 cycles (16
       lanes) or 4 (8 lanes) after its beat 0 reached us. Beat 3 is then
       loaded no earlier than the cycle in which the decision of a clean flit
       can be seen, 2 cycles after its beat 3 lands and one more through the
       sfb.
     - assertion
   * - Each outcome is reached: sent good, a kept flit nullified, a dropped
       flit nullified, an undecided flit nullified, a start lined up behind a
       skip set, a stream given up before its start, a stream giving way to
       a queued flit, a replay read during the flit, and a nullified flit
       sent later from its queue.
     - cover

Run ``txpipe_ct`` visits 353,416 states and keeps the worst replays of 9 and
11 cycles, so the tentative flit does not move the replay bound. Before the
stream lock came in it visited 284,527. The model leaves out the data path.
The CRC over the beats sent, the zero fill of a late beat and the patch
record of an undecided landing slot are left to the testbench and the sfb
checker. The sfb side is reduced to what reaches ``mrt_txs``, so a stream
never breaks, ``sfb_ct_first`` is set whenever the stream needs it, and
there is one stack with credit to spare.

With one stack the properties need only part of the lock. Taken out one at
a time, the lock from the first beat, the lock from a clean decision and
the cycle after an undecided end each leave ``txpipe_ct`` passing, and only
the cycle after the end of a held flit fails it. A flit of that one stack
that commits while the stream owns the slot comes after the decision of the
streamed flit, and by then the decision or the end holds the lock anyway.
The other parts guard against a flit of another stack whose credit comes
while the stream is on, which the model leaves out. That is left to the
checks of ``mrt_txs_chk``.

Trace check against the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run ``txpipe_trace`` of ``make model`` checks that the model follows the RTL
cycle for cycle. ``dv/model/tb_txpipe_trace.sv`` runs ``mrt_txs`` and
``mrt_rply`` at a SEQ_W of 3 with one stack. A stub of the sfb read port
(reads in odd cycles, beat 0 two cycles later) and the ready pattern of
``mrt_ftx`` stand in for those units, and arrivals, ACKs, NAKs and losses
are random. It writes one line per cycle with the model's inputs, what
``mrt_ftx`` took (nothing, a skip set, a NOP, a new flit, a replay, the first
beat of a cut-through flit or a later beat), which read issued, and how a
cut-through flit settled in the cycle its beat 3 was loaded (good when
``mrt_txs`` pushed it on the ring, else nullified).
``dv/model/replay_trace.py`` turns the trace into a copy of the model whose
rule fires only with those inputs. The copy asserts the same take, read and
settling in every cycle, and a cover fails it if the model cannot follow
the whole trace. The covers of worst cases and of cut-through outcomes are
left out of the copy, because one path cannot reach them all.

With cut-through on (plusarg ``ct``) the testbench also stands in for the
landing side of ``mrt_sfb`` and for the far receiver. Flits land one at a
time, a beat every cycle at 16 lanes and every other cycle at 8. The far
receiver holds from the cycle after beat 0 lands until the decision. A clean
or failed flit is decided 2 cycles after its beat 3 lands, a corrected one
11 cycles after, and a clean flit decided late 3 to 8 cycles after. Of the
flits, 30 % are corrected, failed or decided late, in equal parts. The stub
streams a flit as ``mrt_sfb`` does. It starts at beat 0 while
``txs_ct_want`` is high, no stream is on and no read beat holds the port,
and it passes each later beat a cycle after it lands, except when a read
beat holds the port. In 10 % of the streams it also drops one of beats 1 to
3. It gives the decision on ``sfb_ct_decided`` and ``sfb_ct_clean``, holds a
kept streamed flit out of the queue and puts it back at the head when
``txs_ct_want`` falls without ``txs_ct_good``. The ACK and credit fields
that ``mrt_txs`` sends and its NAK request stay constant, so the far
receiver's hold is never cut short for news.

The testbench counts the NAKs accepted in the cycle that loads beat 3 of a
cut-through flit, where the verdict must see them, and the run prints their
sum over the traces (37 in the last run).

.. list-table::
   :header-rows: 1

   * - traces
     - cut-through
     - skip interval
     - ACK or NAK, new flit (% of cycles)
   * - 1 to 6, two per start state
     - off
     - 11, 20
     - 10 and 40, 25 and 70
   * - 7 to 12, two per start state
     - on
     - 11, 20
     - 50 and 15, 70 and 8
   * - 13, at 16 lanes
     - on
     - 11
     - 50 and 15

Each trace is 3,000 cycles, and all thirteen are followed to the end. They
hold 3,062 first beats of payload flits from the queue and 3,787 NAKs, and
traces 7 to 13 hold 278 cut-through flits. The copies with the cut-through
covers put back reach these outcomes over those seven traces.

=================================== =====
outcome                             count
=================================== =====
sent good                           126
kept flit nullified                 84
dropped flit nullified              17
undecided flit nullified            50
start lined up behind a skip set    135
stream given up before its start    9
nullified flit sent from its queue  92
replay read during the flit         0
stream gives way to a queued flit   0
=================================== =====

No trace has a replay read while a cut-through flit is on the wire, and in
none does a flit commit while a stream waits for its start, so those are
checked by run ``txpipe_ct`` alone. The same goes for the stream lock. The
thirteen traces came out the same cycle for cycle before and after the lock
came into ``mrt_txs`` and after its cycle past an undecided end was added,
apart from the code of a lost beat 3, which the trace now gives on its own.
The model from before the lock followed the traces of the first lock. In
trace 13 a flit decided clean meets a NAK in cycle 1,716, the cycle that
loads its beat 3, and both the model and ``mrt_txs`` nullify it.

We took one rule at a time out of copies of the model and checked each copy
against traces 7 to 12, at a time when those traces held back every NAK in
the cycle that loads beat 3. The two NAK rows were checked again against
traces 7 to 13 as they are now. The row of the choice after the end is from
the model before the stream lock, and the last five rows were checked
against traces 7 to 13 with the lock in.

==================================================== ========================
rule taken out                                       traces that failed
==================================================== ========================
start only after beat 0 has been here 2 or 3 cycles   6 of 6
far receiver's hold keeps NOPs back                   6 of 6
kept flit joins its queue when the stream ends        6 of 6
NAK from the take on spoils the flit                  7 of 7
NAK of the beat 3 load cycle spoils the verdict       5 of 7
lost beat spoils the flit                             4 of 6
no choice in the cycle after the flit ends            4 of 6
stream enters only while the slot is free             1 of 6
candidate stream keeps NOPs back                      0 of 6
stream given up for a queued flit                     0 of 6
kept flit shows in its queue 2 cycles after the end  0 of 7
lock from the first beat loaded                       0 of 7
lock from a clean decision                            0 of 7
lock in the cycle after the end                       0 of 7
lock in the cycle after an undecided end              0 of 7
==================================================== ========================

Of the last five rows only the lock in the cycle after the end fails run
``txpipe_ct``, as given under Tentative flit, and the traces see none of
them. The first of the five failed traces 7 and 8 before the lock covered
the cycle after an undecided end. The traces also miss the two rows above
them. A candidate stream is undecided and held by the far receiver nearly
always while it waits, so the hold keeps the NOPs back anyway, and no flit
shows in its queue while a stream is on. With cut-through off we took the
landing bypass, the 8-lane NOP hold-back and the read phase out of copies of
the model in turn, and the check failed each time. Those three were tried
before the cut-through traces were added and not again since.

Running the models
------------------

``make model`` builds every run with rumur, compiles the C it writes with
``-O2 -mcx16`` and runs it. A run fails on any assertion, invariant,
liveness or cover error. Deadlock detection is off, because the end state
with all traffic delivered has no enabled rule, and the liveness property
takes its place. The trace check builds its testbench with Verilator and
compiles each copy of the model at ``-O1``, because the trace tables make
the C large. ``MODELS`` names the runs to do (all by default), and
``MODEL_THREADS`` caps the threads of each checker (every core by default).

The times below are those of the last ``MODEL_THREADS=2 make model`` on the
8-core machine, with a place-and-route job beside it at a load average of 9
to 14. The whole target took 15 min 23 s. The times count the check alone,
without rumur and the C compile, which take up to a minute more per run.
Every run stays inside the 300 s limit that the script puts on it, and
``txpipe_ct`` has the least margin. Its rule has twice the inputs since the
far receiver's hold came in, and rumur copies the state for every input
combination before it evaluates the guard.

.. list-table::
   :header-rows: 1

   * - run
     - time
   * - ``txpipe``
     - 50 s
   * - ``txpipe_ct``
     - 197 s
   * - ``hop_faults``
     - 72 s
   * - ``hop_reset``
     - 18 s
   * - ``hop_power``
     - 19 s
   * - ``hop_stacks``
     - 8 s
   * - ``hop_null``
     - 22 s
   * - ``hop_cut``
     - 124 s
   * - ``hop_cut_ba``
     - 143 s
   * - ``hop_cut_reset``
     - 63 s
   * - ``hop_cut_power``
     - 25 s
   * - ``txpipe_trace``
     - 90 s for 13 traces, the Verilator build included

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
#. A NAK accepted in cycle t takes back every chosen slot whose first beat
   ``mrt_ftx`` has not taken, and a flit whose first beat it has taken goes
   out whole ahead of the replay. The first replay read issues in cycle
   t + 1, or up to 3 cycles later when the read port is busy. A slot boundary
   with nothing ready sends an extra skip set, and the skip pattern is chosen
   at the boundary itself, so it needs no lead time. No NOP is launched while
   a replay read is in flight.
#. An ACK or NAK accepted in cycle t is applied before the slot decision of
   cycle t, except that an ACK does not stop a replay read issued in cycle t
   of a flit it covers. That flit goes out once more and the receiver drops
   it as a duplicate.
#. A nullified flit takes no sequence number at either end. Its receiver
   leaves E and the NAK state alone and takes the ACK, NAK and credit
   fields as from a good NOP, because a NAK that went out in a nullified
   flit is not sent again.
#. A neighbor that does not accept nullified flits is never sent one. Such
   a neighbor sees a CRC error and asks for a NAK it does not need, and its
   one NAK is then spent when a real error follows.
#. While a cut-through flit is unsettled no other new flit is chosen,
   because its sequence number and ring slot depend on how that flit ends.
#. A NAK that comes before the first beat of a cut-through flit is on the
   wire takes the start back like any slot. A NAK from then until its last
   beat nullifies it. A good copy after a NAK would take the place of the
   replay, and the earlier flit would wait for the replay timer.
#. A good cut-through flit counts exactly like a flit sent from its stack
   queue. A nullified one changes nothing at the transmitter, and a kept
   flit then goes out from the head of its stack queue with the same
   sequence number.
#. A cut-through flit counts as a flit the retimer holds from its start
   until its last beat, for the low-power entry check as well.

Rules 15 to 20 are in the specification under Nullified flits and
Cut-through mode.

Rules 13 and 14 first asked for more: every slot not yet on the wire taken
back, the first replay read always in t + 1, and an ACK that stops a replay
read of its own cycle. Once the model had the RTL's timing it showed that
the pipeline does none of these, and since neither the replay bound nor
delivery depends on them, the specification took the pipeline's behaviour
as the rules above state it.

Stopping the read at the ACK was tried, with a flag from ``mrt_rply`` that
gates the read request of ``mrt_txs``. The model then had to end the wait
for a NAK when the flit the NAK asked for is acknowledged, or the next flit
broke the bound. With that change the model kept its worst cases of 10 and
11 cycles and followed the RTL on the random traces, but tb_txs, which
measures to the first flit offered after the NAK, saw 10 and 11 cycles
against its limit of 9 in nine runs. The architecture gives what each of the
stricter rules would cost.

Counterexamples as directed tests
---------------------------------

Each case below is a trace the models produced, either at the worst case of
a bound or after one rule was taken out to see that the model catches it.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected
   * - Replay worst case at 8 lanes, in both phases of the ready cycles
     - ``mrt_ftx`` takes the first beat of a payload flit one cycle before
       the NAK (naming the flit before the oldest) is accepted, and the skip
       interval falls due with the flit's last beat.
     - The flit goes out whole, the interval skip set takes the place of the
       replayed flit in the beat register, and the first beat of the
       replayed flit is complete on the wire 11 cycles after the NAK.
   * - Replay worst case at 16 lanes
     - The NAK (naming the flit before the oldest) is accepted in the cycle
       in which the read of a new flit issues.
     - The replay read waits for the read port until 4 cycles after the NAK,
       and the first beat of the replayed flit is complete on the wire 10
       cycles after the NAK.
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
of a freed entry. In ack_at_read16 and ack_at_read8 the ACK follows in the
next cycle, where it meets the replay read of the oldest flit, and the test
plan gives what they check of the copy that still goes out. The corrupted
NOP on an idle hop runs as tb_lrx idle_nak at the unit and, with the
low-power step and the lost flit after the wake, as tb_fwd lp_nop. The flit
in flight at the grant runs as tb_fwd lp_flit_at_grant, in the changed form
given in the known issues.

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
port, at each cycle offset into a NOP slot in turn, and the
NAK is accepted 0 to 3 cycles after the first skip set that the port sends
while the flit is read. Every slot and offset gets at least three NAKs. A run
fails if a replayed flit reaches the wire more than 12 cycles after the NAK's
acceptance or if a slot and offset is never reached, and it prints the trace
of the worst NAK of each. Delays are counted to the cycle in which the
replayed first beat is complete on the wire, 2 cycles after mrt_ftx takes it
(at 8 lanes its second word). tb_txs has a stub in place of ``mrt_ftx`` and
still adds 3 cycles at 16 lanes, as the unit took before its 16-lane change,
so it prints one cycle more there than the table, which adds 2 to the delay
it gives to the first beat offered. replay_worst8_odd is
replay_worst8 with the sfb read phase one cycle later (rd_phase=1), so that
``mrt_ftx`` takes its beats between the read cycles, the model's second
8-lane phase. In replay_worst8 it takes them in the read cycles.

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
     - 11
   * - ``replay_worst8_odd``
     - 8
     - a flit on the wire
     - 11
     - 11
   * - ``replay_worst8_read``
     - 8
     - skip sets during a read
     - 9
     - 11
   * - ``replay_worst16``
     - 16
     - skip sets during a read
     - 7
     - 9
   * - ``replay_worst16_busy``
     - 16
     - a flit on the wire
     - 9
     - 9

Every case holds the 12-cycle bound. replay_worst8 and replay_worst8_odd
reach the model's worst case at 8 lanes in both phases with the model's
trace (slot 1, offset 7). The flit is on the wire from 1 to 9, the interval
skip set is complete at 9 and the replay at 11. replay_worst16_busy reaches
the worst case at 16 lanes at offset 2 of every slot. There the replay
completes at 9, which puts its read at 4, and the read port can be held up
that long only by a read that issued in the NAK's cycle, as in the model's
trace. At the ports of mrt_top the replay bound of 26 and 32 cycles is still
held only by the NAK checks of the tb_fwd runs.

Cases for nullified flits and cut-through
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case below failed a copy of a model with one rule taken out, and the
stimulus carries that run's trace over to the ports. Sequence numbers are
those of the hop that carries the flit. The test plan gives the run of each
case under Cases from the protocol models. The first three are receive rules
and pass, and the others wait for the transmit start, which is not built.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected
   * - NAK in a nullified flit (fails when the receiver ignores the fields
       of a nullified flit)
     - Payload flit n from neighbor A reaches port A with a CRC error. The
       next flit port A sends is a cut-through flit of direction B to A
       that port A nullifies, so the NAK rides in it. The same with the
       roles of the ports and neighbors swapped, and with a nullified flit
       from neighbor B carrying a NAK for port B.
     - The sender replays from n at once, without waiting for its replay
       timer. No second NAK is sent, and every flit is delivered once.
   * - Nullified flit toward a neighbor without NULL_OK (fails when the
       receiver takes a nullified flit as a CRC error)
     - Neighbor B sends NULL_OK = 0 at training and AB_EN is set. Flits go
       from A to B with corrected symbol errors and with errors that make
       port A NAK.
     - Port B starts no cut-through flit, B_CT_GOOD and B_CT_NULL stay 0,
       and neighbor B never sees a nullified flit. Without the rule a
       nullified flit put neighbor B in NAK state for nothing, and its
       NAK for a real error that followed was never sent.
   * - Nullified flit and the expected sequence number (fails when a
       nullified payload flit advances E)
     - Neighbor A sends payload flit n, then a nullified payload flit with
       seq n + 1, then a NOP with seq n + 1, then payload flit n + 1.
     - Port A commits n and n + 1, counts one flit in A_NULLIFIED, sends no
       NAK and logs no protocol error for the NOP.
   * - Nullified flit cut through (CT-1, fails when the copy of a dropped
       flit is not nullified)
     - With AB_EN set and port B idle, neighbor A nullifies a payload flit
       that port B cuts through. Neighbor A then sends the flit again with
       the same seq.
     - Neighbor B receives the copy nullified and delivers nothing from it.
       A_NULLIFIED and B_CT_NULL count 1 each. The flit sent again is
       delivered once.
   * - NAK while a cut-through flit is on the wire (fails when the NAK does
       not nullify the flit)
     - With AB_EN set and neighbor B granting 2 credits, neighbor A sends
       two flits. Port B sends the first (n) from its queue, and it reaches
       neighbor B with a CRC error. Port B cuts the second through as
       n + 1, and neighbor B's NAK naming n - 1 reaches port B before its
       last beat.
     - The copy goes out nullified and B_CT_NULL counts it. The replay of n
       starts without a replay timeout, n + 1 follows from its stack queue
       with seq n + 1, and neighbor B delivers both once and in order.
   * - Duplicate cut through at the low-power check (fails when the entry
       check does not count a cut-through flit)
     - Neighbor A sends a payload flit and its replay timer expires, so it
       sends the flit again. Both neighbors ask for low power. While the
       duplicate arrives on port A, port B starts it as a cut-through flit.
       The ACK then reaches neighbor A, and both neighbors answer
       LP_CONFIRM.
     - At the second check the retimer sees the cut-through flit on the
       wire and sends LP_CANCEL to both. The copy goes out nullified, the
       flit is delivered once, and no lane goes to electrical idle while the
       copy is on the wire.
   * - New flit chosen during a cut-through flit (fails when the port
       chooses a flit before the last beat)
     - At 16 lanes an idle port starts a cut-through flit, its decision is
       clean, and a flit of another stack enters its queue while beats 1 to
       3 go out.
     - The queued flit is not read before the last beat of the cut-through
       flit. The cut-through flit goes good with seq n and the queued flit
       follows with seq n + 1.
   * - NAK during a cut-through flit at the unit (fails when the NAK does
       not nullify the flit)
     - At 16 lanes the port sends cut-through flit n good, then starts
       cut-through flit n + 1. A NAK naming n - 1 is accepted while beats 1
       and 2 of n + 1 are loaded.
     - n + 1 goes out nullified, the replay of n follows within the 12-cycle
       bound, and then n + 1 again, read from the queue.
   * - Cut-through start with the ring full (fails when the start does not
       need a free ring slot)
     - The port has RPLY_DEPTH flits unacknowledged and nothing queued, and
       a clean flit arrives on the other port.
     - No cut-through flit starts. The flit goes out from its queue once an
       ACK frees a ring slot.
