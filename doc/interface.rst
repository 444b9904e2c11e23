Meuse-RT interface specification
================================

Meuse-RT is a retimer for a die-to-die link. It sits between a compute die on
port A (the near hop) and an I/O die on port B (the far hop), terminates the
link layer of each hop and forwards 256-byte flits between them. Each neighbor
sees an ordinary link partner. A flit arriving on one port is checked,
corrected where possible, stored, acknowledged to its sender and sent again on
the other port under that hop's own sequence numbers, acknowledgments and
credits. The payload and the stack ID pass through unchanged, and the CRC is
carried across by a linear update for the header bytes that change.

This document is the contract at the ports and registers. Everything that a
testbench needs to predict the outputs is here. Internal structure is in
``architecture.rst``.

Parameters
----------

============== ======= ============ ==================================================
Parameter      Default Range        Meaning
============== ======= ============ ==================================================
NUM_STACKS     4       1 to 4       protocol stacks carried (stack IDs 0 to NUM_STACKS-1)
SFB_DEPTH      64      16 to 64     store-and-forward entries per direction
RPLY_DEPTH     64      32 to 128    replay descriptors per transmit port
EB_DEPTH       8       4, 8, 16     receive elastic buffer depth in beats
============== ======= ============ ==================================================

SFB_DEPTH must be at least 4 x NUM_STACKS + 4. RPLY_DEPTH is at most 128, and
a transmit port never has more than min(RPLY_DEPTH, 127) payload flits
unacknowledged.

Ports
-----

Ports A and B are identical and carry the prefixes ``a_`` and ``b_``. In the
table ``x_`` stands for either.

==================== === ===== =========== ============= ======================================================
Port                 Dir Width Clock       Reset value   Meaning
==================== === ===== =========== ============= ======================================================
clk                  in  1                               core and transmit clock, 450 MHz
rst_n                in  1     async                     core reset, active low
x_rx_clk             in  1                               forwarded receive clock of port x, 450 MHz nominal
x_rx_rst_n           in  1     async                     receive front end reset of port x, active low
x_rx_data            in  576   x_rx_clk                  18 physical lanes of 32 bits
x_rx_detect          in  18    async                     per physical lane detect status from the PHY
x_tx_data            out 576   clk         0             transmit word, same layout as x_rx_data
x_tx_idle            out 18    clk         all ones      per physical lane electrical idle
x_sb_tx_clk          out 1     clk         0             sideband clock out
x_sb_tx_data         out 1     clk         0             sideband data out
x_sb_rx_clk          in  1     async                     sideband clock in, oversampled
x_sb_rx_data         in  1     async                     sideband data in, oversampled
paddr                in  12    clk                       APB4 address (byte address, bits 1:0 ignored)
psel                 in  1     clk
penable              in  1     clk
pwrite               in  1     clk
pwdata               in  32    clk
pstrb                in  4     clk                       byte strobes
pprot                in  3     clk                       ignored
prdata               out 32    clk         0
pready               out 1     clk         0
pslverr              out 1     clk         0
irq                  out 1     clk         0             level interrupt, high while an enabled status bit is set
==================== === ===== =========== ============= ======================================================

All outputs are driven from flops clocked by ``clk``.

Clocks
------

``clk`` runs the whole core, the transmit words, the sideband and APB.
``x_rx_clk`` is the PHY's forwarded receive clock of port x. It comes from the
neighbor's reference, so it can differ from ``clk`` by up to 200 ppm in
service. The design is tested at 300 ppm in either sign. Only the receive front
end of a port and the write side of its elastic buffer run on ``x_rx_clk``.

Resets
------

Each reset is asserted asynchronously and released through a two-flop reset
synchronizer in its own clock domain, so the logic behind a reset leaves reset
on the second rising edge of its clock after the reset input rises. The one
exception is the clk side of the receive front end, which x_rx_rst_n reaches
through a synchronizer of clk, as the table says.

================= ======================================================================
Reset asserted    Effect
================= ======================================================================
x_rx_rst_n alone  The receive front end of port x (alignment, deskew, descrambler, the
                  write side of its elastic buffer) is cleared and ignores x_rx_data.
                  The read side of the elastic buffer and the clk side of the front
                  end's clock crossings are cleared through a two-flop synchronizer
                  of clk, on the second rising edge of clk after x_rx_rst_n falls
                  (the third if it falls just before an edge), and leave reset on the
                  second rising edge after it rises.
                  The read side starts again at the set distance behind the first
                  write pointer it sees. The port's training logic sees the loss of
                  alignment and retrains the hop. Sequence numbers, replay contents
                  and credits of both hops are kept, so no flit is lost and the other
                  hop keeps running.
rst_n             Everything is cleared. x_tx_idle is all ones and x_tx_data zero, the
                  sideband outputs are low, pready is low and irq is low. Both hops
                  start again from detect without kept state (see Training), so both
                  neighbors see a link down. Flits held at the time are lost.
================= ======================================================================

No port accepts a transfer while the logic behind it is in reset:

================ ====================================================================
Port             First cycle in which a transfer is accepted again
================ ====================================================================
APB              pready stays low while the core is in reset. An access waiting for
                 pready when the core leaves reset is carried out at the third rising
                 edge of clk after rst_n rises and completes, with pready high, on
                 the fourth. This holds even if the access had been started before
                 the reset.
x_rx_data        Words are ignored until the front end leaves reset (second rising
                 edge of x_rx_clk after x_rx_rst_n rises) and the port has trained.
x_sb_rx          The sideband receiver ignores its inputs until the core leaves reset
                 and then waits for the clock wire to be low for 8 bit times before it
                 accepts a message start.
================ ====================================================================

Lanes, words and bit order
--------------------------

A PHY word has 18 physical lanes of 32 bits. Physical lane P occupies bits
32P+31 to 32P, and bit 32P is the earliest bit in time. Lanes 0 to 15 are the
data lanes of a straight connection and lanes 16 and 17 are spares, but
training may map any 16 (or 8) good lanes to the logical lanes.

A flit is sent as four beats of 64 bytes. Beat k holds flit bytes 64k to
64k+63. Logical lane L carries beat bytes 4L to 4L+3, lowest byte first and
lowest bit first. Inside a 512-bit beat vector byte b is bits 8b+7 to 8b, so
logical lane L's word is simply bits 32L+31 to 32L of the beat.

At 16 lanes a beat takes one word time. At 8 lanes a beat takes two word
times on logical lanes 0 to 7: the first carries beat lanes 0 to 7 and the
second beat lanes 8 to 15, each on the physical lane mapped to logical lane
L mod 8. Skip sets and SDS take two word times as well.

Physical lanes not in use are held in electrical idle (x_tx_idle bit set) with
their data bits zero.

Flit format
-----------

========== ========================================
Bytes      Content
========== ========================================
0 to 3     hop header
4 to 243   payload (240 bytes, opaque)
244 to 247 CRC-32, little-endian
248 to 255 RS parity of two interleaved codewords
========== ========================================

Hop header
~~~~~~~~~~

Header bit i is flit bit i (byte i/8, bit i mod 8).

====== ===== =============== =====================================================
Bits   Width Field           Meaning
====== ===== =============== =====================================================
1:0    2     type            0 NOP, 1 payload, 2 and 3 reserved (unknown type)
3:2    2     stack           stack ID of a payload flit, 0 in a NOP
11:4   8     seq             payload: sequence number. NOP: the sequence number of
                             the next new payload flit its sender will send
19:12  8     ack             cumulative ACK: sequence number of the last payload
                             flit committed in order
20     1     nak             1: this flit carries a NAK naming ``ack``
22:21  2     credit_stack    stack whose credit count follows
30:23  8     credit_count    cumulative credits granted to credit_stack, modulo 256
31     1     reserved        sent as 0, ignored on receive
====== ===== =============== =====================================================

A NOP carries zero in bytes 4 to 243.

CRC
~~~

The CRC is CRC-32 with the IEEE 802.3 polynomial exactly as zlib's ``crc32``
computes it over bytes 0 to 243, stored in bytes 244 to 247 with the least
significant byte first. Because the CRC of a fixed length message is affine,
two flits that differ only in the header satisfy
``crc(new) = crc(old) xor M * (hdr_old xor hdr_new)`` for a constant 32 by 32
matrix M. The retimer forwards a payload flit with exactly this update, never
with a CRC recomputed from its buffered data, so a payload or stack bit flipped
inside the retimer leaves the outgoing CRC wrong and is caught downstream.

The rule holds for a corrected flit too, because the flit the retimer stores
is the corrected one, CRC bytes included. A flit is only accepted after
correction when the CRC of its corrected bytes 0 to 243 equals its corrected
bytes 244 to 247, so the stored flit is as consistent as a flit that arrived
clean, and the header update gives the CRC of the new header over the same
payload. Note that an error in the carried CRC bytes must be corrected in the
stored copy. Forwarding the received CRC bytes with a corrected header and
payload would send a wrong CRC.

Reed-Solomon parity
~~~~~~~~~~~~~~~~~~~

Two RS(128,124) codewords over GF(2^8) protect the flit, with field polynomial
0x11D, generator 2 and first consecutive root alpha^0. Symbol j of codeword c
(c is 0 or 1) is flit byte 2j+c, and symbol 0 is the highest-degree
coefficient. Each codeword therefore has 124 data symbols in bytes 0 to 247 and
four parity symbols in bytes 248+c, 250+c, 252+c and 254+c. This is the
systematic code of ``reedsolo`` (``RSCodec(4, nsize=128, fcr=0, prim=0x11d,
generator=2)``) applied to bytes c, c+2, ..., c+254. Each codeword corrects
two symbol errors.

The receiver corrects a flit in which each codeword has at most two symbol
errors, wherever they are (header, payload, CRC or parity bytes). It then
checks the CRC on the corrected bytes, and the header fields it uses (type,
stack, sequence number, ACK or NAK, credit) are those of the corrected
header, so a corrected flit acts exactly as if it had arrived clean. A flit
whose syndromes show errors that cannot be corrected is uncorrectable. A
correction that makes a wrong flit (more errors than the code corrects, which
the decoder can take for a correctable pattern) is caught by the CRC check
and handled as a CRC failure. Only a flit whose closing beat follows beats 0,
1 and 2 without a skip beat in between is corrected. The parity bytes of a
forwarded flit are computed anew by the transmitter.

Line coding
-----------

Scrambling
~~~~~~~~~~

Every bit of every flit beat is scrambled. Logical lane L has its own 23-bit
LFSR with polynomial x^23 + x^18 + 1. With state s[22:0], each bit in time
order is XORed with s[22], after which the state becomes
{s[21:0], s[22] xor s[17]}. A lane word therefore uses 32 LFSR bits, bit 0 of
the word first. Skip sets, SDS and training sets are not scrambled and the LFSR
holds during them. At 8 lanes the scrambling is the same on the logical beat,
before it is split over two word times.

All sixteen LFSRs load their seeds when an SDS is sent or received, so the
first flit beat after an SDS uses the seed state.

==== ======== ==== ======== ==== ======== ==== ========
Lane Seed     Lane Seed     Lane Seed     Lane Seed
==== ======== ==== ======== ==== ======== ==== ========
0    0x651715 4    0x5E5BCE 8    0x1C22BE 12   0x435943
1    0x3462A9 5    0x0760D7 9    0x764403 13   0x4D5E0C
2    0x134785 6    0x36BB4D 10   0x74133C 14   0x7C6BB0
3    0x24BD72 7    0x5E5703 11   0x05A8C2 15   0x69078F
==== ======== ==== ======== ==== ======== ==== ========

Training set
~~~~~~~~~~~~

A training set (TS) is eight words on every lane it is sent on. The words are
the same on every lane except word 1, which carries the number of the
physical transmit lane.

==== ============================================
Word Value
==== ============================================
0    0xB3C70F2D (marker)
1    {16'hC35A, ~lane[7:0], lane[7:0]}, lane = physical transmit lane 0 to 17
2    0x5A5A0FF0
3    0x4B4B1EE1
4    0x78782DD2
5    0x69693CC3
6    0x1E1E4BB4
7    0x0F0F5AA5
==== ============================================

The marker does not occur at any other bit offset of a repeated training set,
so a receiver can find the bit alignment of each lane by sliding over the
bits until the marker is seen at the same offset in two successive sets. Lane
skew of up to 64 UI is less than half a set, so the word holding the marker
also gives the word alignment of the lanes.

Skip set and SDS
~~~~~~~~~~~~~~~~

A skip set is one beat of 0x8E3B55C1 on every logical lane, unscrambled. An
SDS (start of data stream) is one beat of 0xD2F0961E on every logical lane. At
8 lanes each takes two word times with the same word in both.

A receiver recognises either pattern when at least 12 of 16 logical lanes (6
of 8 at 8 lanes) match exactly, and looks for a skip set only where a flit
may start. Skip sets are sent only between flits. A transmitter may send any
number of skip sets between two flits. It sends one whenever its skip interval
counter (register SKIP_INTERVAL, counted in beats) has expired, at the next
flit boundary, so at most SKIP_INTERVAL + 4 flit beats pass between two skip
sets, and may send additional ones, for example while the first flit
of a replay is being read.

Receive elastic buffer
----------------------

Each port has an elastic buffer of EB_DEPTH beats between x_rx_clk and clk.
The write side stores every beat it is given in the next slot and publishes a
gray write pointer. It never looks at the read side and never drops a beat.
The read side starts a set distance behind that pointer and from then on reads
one slot per read cycle, every cycle at 16 lanes and every second cycle at 8
lanes, without checking each read against the pointer. What keeps a read safe
is the age of the beat at its read, the time from the x_rx_clk edge that
writes it to the clk edge that delivers it on the read side.

The read side samples the write pointer on both edges of clk, through a
two-stage synchronizer whose first stage takes the rising edge and one whose
first stage takes the falling edge. At 8 lanes it uses the rising-edge sample
and the one a cycle older. From the two samples it estimates the fill, in half
beats, as the age of the head beat at its next read less the delay of the
pointer path, rounded down. A half beat is half a cycle at 16 lanes and a
cycle at 8 lanes. For example, at 16 lanes a head beat that will be 2.2 cycles
old at its read has a fill of 4. The fill is reported in x_STATUS[12:8],
clamped to 0 to 31. At 8 lanes, where reads come every second cycle, the
field can read one lower in every other cycle.

Every read compares the fill with the marks below. The low and high
watermarks are 3 and 4.

================================ ====================================================
Fill at the read (half beats)    Action
================================ ====================================================
0 or less                        underflow
1 or 2                           a skip set at the head is delivered twice
3 or 4                           every beat is delivered once
5 to 2 x EB_DEPTH - 2            a skip set at the head is deleted
2 x EB_DEPTH - 1 or more         overflow
================================ ====================================================

A deleted skip set is replaced in the same cycle by the beat behind it. A skip
set delivered twice is not looked at again on its second read. Flit beats are
never deleted or repeated. The watermarks are the same at every depth and
rate, so depths 8 and 16 only add overflow margin.

When the port starts to deliver (x_STATUS link state active) the read side
starts with the head beat at a fill of 3 or 4. If the fill is 5 or more it
first moves the head to the beat after the last one that the falling-edge
sample shows at 16 lanes, or to the last one that the rising-edge sample shows
at 8 lanes, which gives 3 or 4 at the next cycle. That is the set distance. If
the fill is 2 or less it waits. While the port does not deliver, the read side
keeps following the write side this way.

The write side stops between two active periods, in low power or for a
retrain. Once the write pointer sample has not moved for 4 cycles, a read
side that does not deliver drops the beats at the head until the fill is 2 or
less, which leaves the head at the write pointer no later than 12 cycles after
the last write. The first beat delivered in the next active period is
therefore always one written in that period, whether the port starts to
deliver before or after the first write.

A pointer change close to a sampling edge can be taken at either value, so
the fill after a move can also come out at 2 or 5. The read side then waits
or moves the head again until it sees 3 or 4, which can take a few cycles
after the port starts to deliver. Every beat ahead of the first one delivered
is dropped without an error, including beats written after the start, and
the first delivered beat may sit anywhere in a flit. What is fixed is its
age, 1.5 to 2.6 cycles at 16 lanes and 3 to 5.1 cycles at 8 lanes as for any
read at fills 3 and 4. From that beat on, every beat is delivered once and in
order, apart from skip sets at the marks.

An underflow or overflow is detected at the read that would deliver a beat
outside the safe window below, before the beat leaves. That read delivers a
skip beat instead, which breaks the flit at the link layer, the error is
counted in EB_ERR, and the read side stops. After an overflow it moves the
head to the set distance behind the pointer as at a start, dropping the beats
in between, and after an underflow it waits for the fill to reach 3. No beat
is delivered twice or out of order in either case.

At fills 3 and 4 a beat is delivered 1.5 to 2.6 clk cycles after its write at
16 lanes and 3 to 5.1 cycles after it at 8 lanes.

Resets
~~~~~~

Both sides of the buffer are reset when either x_rx_rst_n or rst_n is
asserted, each side through a reset synchronizer of its own clock. When
x_rx_rst_n is asserted alone, the read side is cleared through a two-flop
synchronizer on the second or third rising edge of clk after x_rx_rst_n
falls. After x_rx_rst_n rises the write side stores a beat on the first rising
edge of x_rx_clk, and after rst_n rises it stores beats from the third rising
edge of x_rx_clk on. Beats offered earlier are not stored, and beats still
held when the read side is cleared are lost. The read side leaves reset on
the second rising edge of clk after the core, or after the write side when
x_rx_rst_n is asserted alone. The synchronizers are reset with it, and the
rising-edge one shows its first new sample a cycle after the falling-edge one,
so the read side ignores the fill for three cycles, until both samples and the
older rising-edge sample were taken after the reset. It then starts as
described above. If the write side has already stored beats beyond the set
distance, which is the normal case after x_rx_rst_n alone, the read side
starts at the set distance behind the pointer and the older beats are dropped
without an error. The first beat delivered after a reset therefore has the
same age as at any start.

Occupancy and margins
~~~~~~~~~~~~~~~~~~~~~

A read is safe when the beat is at least half a clk period old (the storage
to read register paths are bounded at 900 ps, setup included, against 1,111
ps) and at least a tenth of a period (222 ps, for hold and for skew inside
each clock tree) younger than the write that reuses its slot. The slot is
reused EB_DEPTH beat times after the write, so the safe window is 0.5 to
EB_DEPTH - 0.1 cycles at 16 lanes and 0.5 to 2 x EB_DEPTH - 0.1 cycles at 8
lanes. The write pointer path to the first synchronizer stage is bounded at
300 ps (0.135 cycle), so the fill reads the age less a delay d of 0 to 0.135
cycle.

The lower end of d holds because a first stage never takes a pointer change
that reaches it later than its hold time after the edge, and the
clock-to-output delay of the pointer flop alone is longer than that. The
testbench synchronizer model has no such delay and takes a change up to 20
ps after the edge at random, so in simulation d runs from -20 ps (-0.009
cycle) to 20 ps. The bound checker widens d and the lower edge of the safe
window by the model's window for that reason.

Between two skip sets at the head the age drifts by the clock offset times
the beats in between, a drift of D beats. At 300 ppm D is 0.08 beat at a skip
interval of 256, 0.31 beat at 1,024 and 0.62 beat at 2,048, and the largest
offsets under Targets come to 0.9 beat at every interval. While the drift is
positive, deletions hold the age between the deletion mark and one beat below
it plus the drift, and while it is negative, insertions hold it between the
insertion mark and one beat above it less the drift. The age in service,
less d, is therefore 1.5 - D to 2.5 + D cycles at 16 lanes and 3 - 2D to
5 + 2D cycles at 8 lanes.

The flags fire only outside that band and on every read outside the safe
window. At 16 lanes an age under 0.5 cycle gives a fill of 0 or less, and an
age over EB_DEPTH - 0.1 cycles gives at least 2 x EB_DEPTH - 1 even with the
full pointer delay. At 8 lanes the same holds with the cycle as the half beat.
The band stays clear of both flags while D is under one beat, at every depth
and rate, so the largest offsets under Targets hold at every depth. A drift
of a beat or more per skip interval can't be absorbed at any depth, since an
interval may bring a single skip set and a skip set moves the fill by one
beat.

The margins below are the distances in clk cycles from the band (with the
full pointer delay on the upper side) to the safe window, at 300 ppm and a
skip interval of 1,024 (D = 0.31) and at the largest offsets (D = 0.9).

======== ===== ========================= ================ ================ ================ ================
EB_DEPTH Lanes Safe window (cycles)      Underflow margin Overflow margin  Underflow margin Overflow margin
                                         D = 0.31         D = 0.31         D = 0.9          D = 0.9
======== ===== ========================= ================ ================ ================ ================
4        16    0.5 to 3.9                0.69             0.95             0.10             0.36
4        8     0.5 to 7.9                1.88             2.14             0.70             0.96
8        16    0.5 to 7.9                0.69             4.95             0.10             4.36
8        8     0.5 to 15.9               1.88             10.14            0.70             8.96
16       16    0.5 to 15.9               0.69             12.95            0.10             12.36
16       8     0.5 to 31.9               1.88             26.14            0.70             24.96
======== ===== ========================= ================ ================ ================ ================

The mark of a deletion also covers the beat that replaces the skip set, which
is one beat younger but never under 1.5 cycles old at 16 lanes (3 at 8
lanes), and the second read of an inserted skip set, one beat older but inside
the band.

Link states and training
------------------------

Each port runs its own link state machine. Every step is agreed with the
neighbor over the sideband (see Sideband). The states are reported in the
port's STATUS register.

========= ==== =================================================================
State     Code Meaning
========= ==== =================================================================
DOWN      0    port disabled or waiting to retry, every lane idle
DETECT    1    waiting for at least 8 detected lanes and the neighbor's
               DETECT, every lane idle
LANE_TEST 2    training sets on all 18 lanes, per-lane error counting
CONFIG    3    lane map agreed, training sets on the chosen lanes, deskew
ALIGN     4    deskewed, waiting for the neighbor's ALIGNED and the SDS
ACTIVE    5    flits flow
RETRAIN   6    reported while a retrain of an active hop is in progress
LOW_POWER 7    electrical idle on every lane
========= ==== =================================================================

Link-up
~~~~~~~

1. DETECT. The port leaves DOWN when it is enabled (CTRL) and at least 8 bits
   of x_rx_detect are set. It sends TRN_DETECT with its kept flag and waits for
   the neighbor's TRN_DETECT. The kept flag is 1 only if the port holds the
   link-layer state of an earlier active period of this hop.
2. If either kept flag is 0, both ends clear the hop's link-layer state before
   going further (sequence numbers restart at 0, replay ring empty, credit
   counts 0). A port that held state reports a link down of the hop. A port
   that held none, as at the first link-up after reset, reports none. A
   retrain therefore never resumes against a neighbor that lost its state.
3. LANE_TEST. Both ends send training sets on all 18 lanes. The receiver
   aligns every lane and reads the lane number in word 1. It starts the window
   when every detected lane is aligned, at least 256 and at most 8,192 cycles
   after LANE_TEST begins, then counts words in
   error per lane over a window of 1,024 words. A lane is good if it is
   aligned, shows a consistent lane number 0 to 17 and has at most 2 words in
   error. Every word of the window in which a lane is not aligned counts as in
   error, whether the lane is detected or not. The receiver then sends
   TRN_LANES with an 18-bit mask of the good lanes, indexed by the neighbor's
   transmit lane number.
4. Width. When both TRN_LANES have been exchanged, both ends compute the hop
   width from both masks: 16 if both have at least 16 good lanes, otherwise 8
   if both have at least 8, otherwise the attempt fails.
5. CONFIG. Each transmitter maps logical lanes 0 to W-1 onto the W
   lowest-numbered lanes of the mask it received, in ascending order, sends
   training sets on those lanes only and idles the rest. Each receiver maps
   logical lane L to the physical receive lane that carries that transmit
   lane, so lane reversal and spare lanes need no special case. When the
   receiver has deskewed the used lanes it sends TRN_ALIGNED.
6. ALIGN. A port that has sent and received TRN_ALIGNED finishes the training
   set in progress, sends an SDS and then flits. Its receiver enters ACTIVE on
   the first SDS after it sent TRN_ALIGNED.

A TRN_DETECT that arrives while training is held and used at the next DETECT
step. One held from before ACTIVE is discarded on entering ACTIVE. A
TRN_DETECT discards any TRN_LANES and TRN_ALIGNED received before it.

A step that does not complete within 65,536 cycles fails the attempt. After a
failed attempt the port waits 4,096 cycles in DOWN and starts again from
DETECT.

Retrain
~~~~~~~

A port retrains its hop when, in ACTIVE:

* the number of NAKs sent, NAKs received and replay timeouts since the last
  progress reaches RETRAIN_CFG.ERR_LIMIT (progress is a received ACK that
  frees a flit, or a flit newly committed from the hop while no flit toward
  it waits for acknowledgment),
* no good flit, NOP or payload, has arrived for RETRAIN_CFG.IDLE_LIMIT flit
  slots (a nullified flit counts as good here),
* a used lane loses its detect status, or the receive front end loses
  alignment (including a reset of x_rx_rst_n),
* software writes CTRL.x_RETRAIN, or
* the neighbor sends TRN_DETECT.

A reset of x_rx_rst_n, or a loss of alignment, also acts during training,
and the port repeats what the reset undid. In LANE_TEST the receiver starts
its window again once the front end is out of reset, within the bounds of
step 3 counted from then. In CONFIG it deskews again before it sends
TRN_ALIGNED. After sending TRN_ALIGNED it enters ACTIVE if it still sees the
neighbor's SDS, and otherwise it retrains from DETECT 1,024 cycles after its
own SDS, when the neighbor is ACTIVE and takes the TRN_DETECT as a trigger.
That retrain counts toward RETRAIN_LIMIT like any DETECT entered with state
kept, and the other cases do not count. In training a lost detect is no
trigger. A step that it stalls fails at its timeout, and the next lane test
leaves the lane out.

A neighbor that starts a retrain idles its lanes at once. Until its
TRN_DETECT arrives, the port judges what those lanes carry as flits, so such
a retrain can add UNCORRECTABLE or CRC_FAIL counts, a NAK, a log entry and
the uncorrectable or CRC failure interrupt bit.

A retrain runs the link-up steps with the kept flag set. Every flit in flight
on the hop is lost. Sequence numbers, replay rings, credit counts and NAK
state of both ends are kept, and both ends then replay from their oldest
unacknowledged flit. The other hop keeps running. While a hop retrains, flits for it collect
in the store-and-forward buffer until its upstream credits run out.

Link down
~~~~~~~~~

Every DETECT entered while the port holds state counts as one retrain, and
progress as defined under Retrain clears the count. A flit toward the hop that
the neighbor keeps rejecting therefore leads to link down even while the
neighbor's own flits keep arriving. A retrain trigger or a failed attempt
with the count at RETRAIN_CFG.RETRAIN_LIMIT or above takes the hop to link
down, so a limit of 0 takes it down at the first trigger. It logs a fatal
error naming the oldest unacknowledged entry, sets the status bit for link
down and sends TRN_DOWN. On link down the hop's link-layer state is cleared,
the flits queued or waiting for acknowledgment toward that hop at that moment
are discarded and counted in the port's DROPPED counter, and their entries
are returned to the upstream credit pool. Flits that arrive for a hop after
it went down wait in the buffer, and the upstream hop stalls when its credits
run out, until the hop is up again.
Flits that came from the downed hop and wait in the other buffer are still
forwarded, because they were acknowledged. Delivery is exactly once and in
order per stack and direction for every flit that did not cross a link down.
A flit that was unacknowledged at its sender, or queued in the retimer toward
a hop, when that hop went down may be lost. It is never delivered twice, and
a later flit of its stack never overtakes it. The
port retries from DETECT with the kept flag clear. A port that receives
TRN_DOWN clears the hop's link-layer state in the same way, reports a link
down if it held state (not fatal), waits 4,096 cycles in DOWN and retries from
DETECT with the kept flag clear.

Low power
~~~~~~~~~

The retimer enters low power only as a whole, and only with CTRL.LP_EN set
(otherwise every request is declined).

1. A neighbor asks with LP_REQ. The retimer holds the first request pending,
   with no reply and NOPs still flowing.
2. If the waiting neighbor sends a payload flit, or LP_CFG.TIMEOUT expires,
   the retimer sends LP_DECLINE to it.
3. When both neighbors have asked and both store-and-forward buffers and both
   replay rings are empty, no NAK is outstanding and no retrain runs, it sends
   LP_GRANT to both, and otherwise LP_DECLINE to both.
4. A neighbor that receives LP_GRANT stops sending payload and answers
   LP_CONFIRM if it has sent no payload flit since its request and has no
   unacknowledged flit, and LP_ABORT otherwise.
5. After both confirmations the retimer checks again that everything is
   empty. It then sends LP_ENTER to both and drives electrical idle on every
   lane. Otherwise it sends LP_CANCEL to both and traffic continues.

On entry both hops go idle and every flit in flight is dropped. In LOW_POWER
an LP_WAKE message from either neighbor, or a write of CTRL.WAKE,
wakes both hops. The retimer sends LP_WAKE to both neighbors and both hops
retrain with the kept flag set.

The handshake has these further rules.

* A waiting request is declined LP_CFG.TIMEOUT x 16 cycles after it was
  received, so a TIMEOUT of 0 declines a lone request at once. The payload
  flit that declines it is a new payload flit committed from that neighbor.
  NOPs, duplicates and dropped flits do not count.
* If the waiting neighbor's payload flit or the timeout comes in the cycle
  of the other neighbor's request, the waiting request is declined and the
  new one waits alone.
* No retrain runs when both ports are in ACTIVE. A hop in any other state,
  DOWN included, fails the check.
* Clearing CTRL.LP_EN declines a waiting request at once. After a grant it
  makes the check that follows both answers fail, so LP_CANCEL goes out. It
  does not wake a retimer that is already in low power.
* There is no timeout on the answers. A hop whose link-layer state is
  cleared after the grant (link down, or a neighbor that comes back without
  kept state) counts as an LP_ABORT from its neighbor.
* An LP message that the current step does not expect is ignored. This
  covers a repeated LP_REQ, an LP_REQ after the grant or in low power, an
  LP_CONFIRM or LP_ABORT outside a grant or a second answer, and LP_WAKE or
  CTRL.WAKE outside low power.
* Every lane is in electrical idle (x_tx_idle all ones) before the LP_ENTER
  message has finished on the sideband.
* In LOW_POWER a TRN_DETECT from a neighbor wakes its hop. A hop that leaves
  LOW_POWER on its own (TRN_DETECT, TRN_DOWN or CTRL.x_EN cleared) wakes the
  other one, and LP_WAKE is sent to both neighbors as for any wake.
* After LP_WAKE or CTRL.WAKE, LP_WAKE goes out on each sideband ahead of
  that port's TRN_DETECT. A hop that left LOW_POWER on its own may send its
  TRN_DETECT first.
* The wake is a retrain of each hop. STATUS reads RETRAIN until ACTIVE,
  RETRAINS and the retrain interrupt bit count it, and it counts toward
  RETRAIN_LIMIT like any DETECT entered with kept state.
* A reset of x_rx_rst_n in LOW_POWER clears the receive front end and leaves
  the hop in low power. The hop trains as usual at the next wake. rst_n in
  LOW_POWER clears everything, as at any other time, and no LP_WAKE is sent.

LP_STATUS shows a request as pending from the cycle after it is received
until LP_GRANT or LP_DECLINE is decided, and shows low power from the entry
decision until the wake.

Hop link protocol
-----------------

The two ends of a hop follow the same rules. What follows is written for one
direction: a sender and a receiver.

Sequence numbers and acknowledgment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Payload flits carry sequence numbers modulo 256, starting at 0 after a fresh
link-up. NOPs are never stored for replay. A sender never has more than 127
payload flits unacknowledged.

The receiver keeps E, the next expected sequence number. A flit is good when
its RS check passes (after correction) and its CRC is right. A nullified flit
(see Nullified flits) is not classified here. For a good flit,
d = (seq - E) mod 256 classifies it:

========= ================= ========================================================
d         Payload flit      NOP
========= ================= ========================================================
0         new: committed    nothing missing: clears NAK state
1..127    gap: NAK          gap: NAK
128..255  duplicate:        protocol error, ignored
          dropped, counted
========= ================= ========================================================

A new payload flit is committed when its stack has a granted credit. E
advances at the commit, and the flit is then written into the store-and-forward
buffer. The ACK names it only once it is written. Every flit the receiver's port sends carries ack = E-1, so
acknowledgments coalesce without extra traffic. In the retimer the ACK offered
to the transmitter names a kept flit at most 6 cycles after its commit when
no earlier kept flit is still being written.

NAK
~~~

A bad flit, a gap, or a new payload flit that cannot be committed makes the
receiver send one NAK: the next flit it sends carries nak = 1 and ack = E-1,
and the receiver enters NAK state. It sends no further NAK until NAK state
clears, which happens when the expected flit is committed or when a good NOP
arrives whose seq equals E. Later flits carry nak = 0 with the same ack. Once requested, a NAK is sent
even if the NAK state clears before it goes out.

Replay
~~~~~~

A sender keeps every payload flit it sent until it is acknowledged. On an ACK
it frees every flit up to and including the named one. The retimer frees them
one per cycle behind any it is still freeing, so the last one leaves its replay
ring at most RPLY_DEPTH + 1 cycles after the ACK is received. On a NAK naming n it
also frees up to n, then sends again every flit after n in order, then goes on
with new flits. A NAK during a replay restarts the replay from its own point.
A replayed flit keeps its sequence number and payload. An ACK or NAK naming a
number outside [oldest-1, next-1] is a protocol error and is ignored.

The replay timer restarts on every ACK that frees a flit and runs while flits
are unacknowledged. Its limit must be longer than the hop's round trip. When it reaches REPLAY_TIMEOUT cycles the sender replays
from its oldest unacknowledged flit.

Credits
~~~~~~~

Credits are granted per stack by a cumulative count, modulo 256, that only the
receiver advances, by one for each store-and-forward entry it makes available
to that stack. Both counts start at 0 after a fresh link-up. Each flit's header
carries one stack's current count. The sender accepts a count when
(new - old) mod 256 is 1 to 127. An equal count carries no news, and an older
one is a protocol error. The modulus of 256 is sound because a stack never
owns more than 127 entries of one buffer. It may send a
new payload flit of stack s while it has sent fewer first transmissions of
stack s than the count allows. A replayed flit uses no credit. A NOP needs no
credit, so ACKs and credit counts always flow.

The retimer's receiver grants from its store-and-forward buffer of SFB_DEPTH
entries per direction. Each stack always owns 4 entries, granted or occupied.
The remaining SFB_DEPTH - 4 x NUM_STACKS form a shared pool, of which a stack
may hold at most POOL_CAP entries (granted or occupied). An entry is freed
when the downstream neighbor acknowledges its flit. At every cycle the sum of
occupied(s) + outstanding(s) over the stacks is at most SFB_DEPTH, and for
every stack s it is at most 4 + POOL_CAP(s) unless the cap was lowered below
what s already held. A cap lowered below what a stack holds stops its grants
until it holds fewer than 4 + POOL_CAP(s). The header names stacks in turn,
each time choosing the next stack whose count changed since it was last sent,
or the next stack in turn when none changed.

Order
~~~~~

Order is kept per stack in each direction. Flits of different stacks may pass
each other in the retimer, because the transmitter interleaves stacks by
deficit round robin and a stack without downstream credit must not block the
others.

Nullified flits
~~~~~~~~~~~~~~~

A sender can cancel a flit it has already started by nullifying it at its
last beat. A nullified flit carries in its CRC field (bytes 244 to 247,
little-endian) the bitwise complement of the CRC of its bytes 0 to 243 as
sent. Its RS parity is encoded over the flit as sent, CRC field included, so
the receiver decodes and corrects it like any other flit.

After RS correction the receiver compares the CRC field with the CRC it
computes. A field equal to the CRC is a good flit as before. A field equal to
the complement of the CRC marks the flit nullified, and any other value is a
CRC failure. For a nullified flit the receiver:

* drops its payload and its sequence number silently, so it sends no NAK,
  leaves E and the NAK state alone, uses no credit, commits nothing, does not
  count it as a duplicate and logs no error,
* takes its ACK, NAK and credit fields as from a good NOP when its type is
  payload or NOP, with the same window checks and protocol errors,
* ignores every field of a nullified flit of a reserved type,
* counts it in the NULLIFIED counter of the port (A_NULLIFIED or
  B_NULLIFIED), and
* treats it as a good flit for the IDLE_LIMIT retrain trigger.

An RS uncorrectable flit stays an error whatever its CRC field holds.

The ACK, NAK and credit fields of a nullified flit are real. A NAK that its
sender had pending may have gone out in a nullified flit, and the sender does
not send it again, so a receiver that ignored these fields would wait for the
replay timer.

A port sends nullified flits only to a neighbor that accepts them. Each end
announces this in bit 5 (NULL_OK) of the TRN_DETECT body, and the retimer
sends 1 on both ports. A port keeps the NULL_OK bit of the last TRN_DETECT
it received and uses it from then on. The kept value is 0 after reset and is
cleared whenever the hop's link-layer state is cleared (a fresh link-up, or a
link down sent or received). At a fresh link-up the clear comes before the
bit of that link-up's TRN_DETECT is taken, so the hop ends up with the
neighbor's new value. The kept value reads in x_STATUS bit 6. A neighbor
that sent NULL_OK = 0 is never sent a nullified flit, and the retimer then
does not cut through toward it (see Cut-through mode).

A nullified flit does not take a sequence number. For example, port B sends
payload flit 41, then starts a flit with seq 42 and nullifies it. Neighbor B
drops it and still expects 42. It takes the flit's ACK of 17 as if a NOP had
carried it, and commits the next payload flit with seq 42 as new.

Transmit scheduling
~~~~~~~~~~~~~~~~~~~

A NAK flag goes out on the next flit the receiver's port sends, payload or
NOP, and its ACK field holds the expected number minus one at the time it is
sent.

Each transmit flit slot carries, in priority order: the next flit of a replay;
a new payload flit chosen by deficit round robin over stacks that have a
queued flit, downstream credit, and room under the unacknowledged limit and in
the replay ring, with DRR_QUANTUM flits per stack per round; otherwise a NOP.
While a chosen flit or the first flit of a replay is still being read, the
slot boundary carries a skip set instead of a NOP. The same applies while a
landing flit holds the port. A flit received at the other port holds this
port from the second cycle after its beat 0 leaves the elastic buffer of that
port up to and including the cycle of its commit decision, as long as all of
the following are true:

- its header (bytes 0 to 3 of beat 0, as received) has the payload type, a
  legal stack with a granted credit in the store-and-forward buffer, and the
  sequence number E of the receiving port,
- this port has downstream credit for that stack and room under the
  unacknowledged limit and in the replay ring,
- this port has no replay pending or running, no flit chosen and no queued
  flit it could choose.

A duplicate or a flit behind a gap never holds a port. When a held flit is
dropped, the hold ends in the cycle after its verdict or decision. For a flit
whose beats stop arriving it ends at most 13 cycles after its beat 0 left the
elastic buffer. Once a hold has ended without a flit, and until the port has
sent a header, a slot boundary carries a NOP despite a new hold whenever, in
the cycle before, the ACK, the NAK flag or a credit count differed from the
last header sent.
Otherwise a slot without payload always carries a NOP, so acknowledgments and
credits flow in both directions whatever the traffic. The skip sets sent
during a hold are ordinary skip sets, and the SKIP_INTERVAL rule applies to
them as to any other.

Errors
~~~~~~

================================ ================================================ =========
Error                            Outcome                                          Log code
================================ ================================================ =========
CRC failure                      flit dropped, NAK, CRC_FAIL counted              0x01
RS errors beyond correction      flit dropped, NAK, UNCORRECTABLE counted         0x02
sequence gap                     flit dropped, NAK                                0x03
payload without credit           flit dropped, NAK, PROTO_ERR counted             0x04
unknown type                     flit dropped, NAK, PROTO_ERR counted             0x05
stack ID >= NUM_STACKS           flit dropped, NAK, PROTO_ERR counted             0x06
ACK or NAK outside the window    field ignored, PROTO_ERR counted                 0x07
credit count outside the window  field ignored, PROTO_ERR counted                 0x08
  or credit stack >= NUM_STACKS
elastic buffer overflow          skip beat delivered, EB_ERR counted, beats       0x09
                                 dropped to the set distance, flit then bad
elastic buffer underflow         skip beat delivered, EB_ERR counted, reading     0x0A
                                 waits for the set distance, flit then bad
lane loss                        retrain                                          0x0B
retrains without progress        link down, fatal                                 0x0C
sideband message CRC failure     message dropped, sideband NAK, sideband          0x0D
                                 interrupt bit set
reserved sideband opcode         message dropped and acknowledged, sideband       0x0D
                                 interrupt bit set
NOP sequence number behind E     ignored, PROTO_ERR counted                       0x0E
closing beat too early           no flit ends, NAK, PROTO_ERR counted             0x0F
duplicate                        dropped, acknowledged, DUPLICATES counted        none
nullified flit                   payload and seq dropped, no NAK, NULLIFIED       none
                                 counted
================================ ================================================ =========

A closing beat (a flit beat with index 3) ends a flit only when at least
three flit beats, of any index, came after the closing beat that last ended a
flit. A closing beat that comes sooner is too early: it ends no flit, takes
no landing slot and is never committed, and the receiver sends a NAK, counts
PROTO_ERR and logs code 0x0F. Skip beats are not flit beats. The count
starts full when the port becomes ACTIVE, so the first closing beat of an
active period always ends a flit, and a too-early closing beat before the
first beat 0 of an active period is ignored without a NAK or a count. A
too-early closing beat is a flit beat, so it counts toward the three. For
example, after a closing beat that ended a flit, the beats 2, 3 (a flit that
lost its first two beats in an elastic buffer overflow) give a too-early
closing beat, and the beats 0, 1, 2, 3 that follow end the next flit as
usual. A run of closing beats 3, 3, 3, 3 after a flit end gives three
too-early closing beats, and the fourth ends a flit.

A flit whose closing beat does not follow beats 0, 1 and 2 without a skip
beat in between is dropped with a NAK and counted nowhere, because the
elastic buffer error that caused it is counted already. A closing beat that
comes before the first beat 0 of an active period ends a flit that started
before it and is dropped without a NAK. A flit is checked in
this order, and only the first failing check counts: RS, CRC, type, stack,
sequence number, credit. The nullified test sits in the CRC step, after RS.
A CRC field equal to the complement of the computed CRC ends the checks
there, so a nullified flit is never judged by type, stack, sequence number or
credit, and only its ACK, NAK and credit fields are used. A corrected flit
passes the RS check, and every later check, as well as the header in the
error log, uses its corrected bytes. The credit field of a good flit is
checked and counted on its own. The ACK, NAK and credit fields are read from
every good NOP or payload flit, including gaps, duplicates and flits dropped
for credit or stack, and from every nullified NOP or payload flit, but never
from a flit of a reserved type.

The first error of a kind listed with a log code is written to the error log
when the log is empty, and the matching interrupt status bit is set. When both
ports raise a logged error in the same cycle, port A's is logged. None of
these errors corrupts link state.

Sideband
--------

Physical layer
~~~~~~~~~~~~~~

Each port has a sideband pair in each direction, clock and data, at 112.5
Mb/s (clk divided by four). The clock wire toggles only during a message. The
transmitter holds the clock low for two cycles and high for two cycles per
bit, changes data at the falling clock edge, and sends message bit 0 first.
The receiver oversamples both wires through synchronizers and takes the data
bit at each rising clock edge. A message is 64 bits. Between messages the
clock stays low for at least 8 bit times (32 cycles). A receiver that sees the
clock low for 8 bit times in the middle of a message discards the partial
message.

Message format
~~~~~~~~~~~~~~

====== ===== =========================================================
Bits   Width Field
====== ===== =========================================================
3:0    4     opcode
7:4    4     seq (0 in SB_ACK, SB_NAK and SB_SYNC)
55:8   48    body, by opcode
63:56  8     CRC-8 over bits 55:0
====== ===== =========================================================

The CRC-8 uses polynomial x^8 + x^2 + x + 1 with initial value 0: for bit i
from 0 to 55, with f = crc[7] xor bit i, crc becomes {crc[6:0], 0} xor
(f ? 0x07 : 0x00).

Acknowledgment and retry
~~~~~~~~~~~~~~~~~~~~~~~~

Every message other than SB_ACK, SB_NAK and SB_SYNC carries a sequence number modulo
16, and a sender has at most 4 messages unacknowledged. The receiver accepts a
message whose seq is the next expected one, and answers every good message
with SB_ACK naming the last seq accepted in order, which also re-acknowledges
duplicates. A message with a bad CRC is dropped and answered with SB_NAK
naming the next expected seq. A sender resends from the named seq on SB_NAK,
and from its oldest unacknowledged message when none has been acknowledged for
2,048 cycles. Each message is therefore delivered once and in order.
An SB_ACK or SB_NAK outside the sender's window is ignored. A partial message
that is dropped gets neither SB_NAK nor a log entry and is resent after the
timeout.

Sequence numbers are brought into step with SB_SYNC. After its reset a port
numbers its messages from 0 and sends SB_SYNC with body bit 0 clear
(request). Until it receives an SB_SYNC reply it sends nothing but SB_SYNC and
takes no message from its clients. It also accepts no sequenced message and
ignores SB_ACK and SB_NAK. A message with a bad CRC is still logged with code
0x0D and sets the sideband interrupt bit, but gets no SB_NAK. The request is
sent again 2,048 cycles after the previous one as long as no reply has
arrived.

A port that receives an SB_SYNC request, whether or not it is waiting itself,
sets its next expected sequence number to 0 and answers with SB_SYNC with body
bit 0 set (reply), which goes out before any other message. Its oldest
unacknowledged message then becomes seq 0, and all unacknowledged messages are
sent again in order. Any SB_SYNC also sets the receiver's next expected number
to 0 and cancels an SB_ACK or SB_NAK still owed. SB_SYNC is never
acknowledged.

A reset of one end alone, such as a pulse of rst_n while the neighbor keeps
running, therefore loses no message that the other end still holds. Messages
queued at the end that was reset are lost with it. A message that end
delivered before its reset but had not yet acknowledged is delivered again
after the exchange.

Opcodes
~~~~~~~

====== ========== ==========================================================
Opcode Name       Body
====== ========== ==========================================================
0x0    SB_ACK     [3:0] last seq accepted
0x1    SB_NAK     [3:0] next expected seq
0x2    REG_RD     [11:0] byte address, [15:12] tag
0x3    REG_WR     [11:0] byte address, [15:12] tag, [47:16] data
0x4    REG_CPL    [0] error, [15:12] tag, [47:16] read data (0 for a write)
0x5    TRN        [3:0] kind, rest by kind (below)
0x6    LP         [3:0] kind: 0 REQ, 1 GRANT, 2 DECLINE, 3 CONFIRM, 4 ABORT,
                  5 ENTER, 6 CANCEL, 7 WAKE
0x7    FWD        [47:0] forwarded unchanged to the other port's neighbor
0x8    ERR_RPT    [7:0] log code, [8] port (0 A, 1 B), [47:16] detail
0x9    IRQ        [0] level of irq
0xA    SB_SYNC    [0] 0 request, 1 reply (seq field 0)
others            reserved: dropped, acknowledged, logged with code 0x0D,
                  sideband interrupt bit set
====== ========== ==========================================================

====== ============= ==========================================================
Kind   TRN message   Body bits
====== ============= ==========================================================
0      TRN_DETECT    [4] kept, [5] NULL_OK (1: the sender accepts nullified
                     flits)
1      TRN_LANES     [22:5] good lane mask, indexed by the receiver's view of
                     the sender's transmit lanes
2      TRN_ALIGNED   none
3      TRN_DOWN      none
====== ============= ==========================================================

A register request arriving on a sideband is executed like an APB access and
answered with REG_CPL carrying the same tag. An address that APB would answer
with PSLVERR gives error = 1. ERR_RPT and IRQ are sent to the neighbors
selected in IRQ_DEST.

Registers
---------

Registers are 32 bits at word addresses. Reads of unmapped addresses return 0
with PSLVERR. Writes to unmapped addresses and to read-only registers are
ignored with PSLVERR. pstrb selects the bytes written. Bits that the table
does not name read 0, and writes to them are ignored. Every access completes
with pready high in its first access cycle, except while the core is in reset.

============ ================ ====== ========== ============================================
Address      Name             Access Reset      Fields
============ ================ ====== ========== ============================================
0x000        ID               RO     0x4D525401 block ID and version
0x004        PARAM            RO     build      [2:0] NUM_STACKS, [15:8] SFB_DEPTH,
                                                [23:16] RPLY_DEPTH, [28:24] EB_DEPTH
0x008        CTRL             RW     0x00000003 [0] A_EN, [1] B_EN, [4] LP_EN,
                                                [8] A_RETRAIN, [9] B_RETRAIN, [12] WAKE
                                                (bits 8, 9 and 12 write 1 to act, read 0)
0x00C        SKIP_INTERVAL    RW     1024       [12:0] beats between skip sets, clamped
                                                to 256..4096 on write
0x010        REPLAY_TIMEOUT   RW     1024       [15:0] cycles, 0 reads as written and
                                                acts as 1
0x014        RETRAIN_CFG      RW     0x10000408 [7:0] ERR_LIMIT (8), [11:8] RETRAIN_LIMIT
                                                (4), [14:12] reserved, [31:16] IDLE_LIMIT
                                                in flit slots (4096), 0 disables
0x018        DRR_QUANTUM      RW     0x01010101 [8s+7:8s] quantum of stack s in flits,
                                                0 acts as 1
0x01C        POOL_CAP         RW     see text   [8s+7:8s] pool cap of stack s
0x020        LP_CFG           RW     0x00000400 [15:0] pending request timeout in units
                                                of 16 cycles
0x024        CT_CTRL          RW     0          [0] AB_EN, [1] BA_EN (cut-through mode per
                                                direction)
0x040        A_STATUS         RO     0          [3:0] link state, [4] width 8, [5] kept,
                                                [6] NULL_OK, [12:8] elastic buffer fill
                                                in half beats
0x044        A_RX_LANES       RO     0          [17:0] good receive lanes of the last
                                                lane test, bit P for physical lane P
0x048        A_TX_LANES       RO     0          [17:0] transmit lanes in use
0x050        B_STATUS         RO     0          as A_STATUS
0x054        B_RX_LANES       RO     0          as A_RX_LANES
0x058        B_TX_LANES       RO     0          as A_TX_LANES
0x060        LP_STATUS        RO     0          [0] low power, [1] A request pending,
                                                [2] B request pending
0x080        IRQ_STATUS       W1C    0          see below
0x084        IRQ_ENABLE       RW     0          same bits as IRQ_STATUS
0x088        IRQ_DEST         RW     0x00000001 [0] irq pin, [1] IRQ and ERR_RPT messages
                                                to neighbor A, [2] to neighbor B
0x08C        ERRLOG_CODE      W1C    0          [7:0] log code, [8] port, [31] valid;
                                                writing 1 to bit 31 clears the log
0x090        ERRLOG_DETAIL    RO     0          code-specific detail (received header,
                                                or sfb entry and sequence number)
0x100-0x13C  A counters       RC     0          per-hop counters of port A (below)
0x140-0x17C  B counters       RC     0          per-hop counters of port B
0x180        A_NULLIFIED      RC     0          nullified flits received on port A
0x184        A_CT_GOOD        RC     0          cut-through flits sent good on port A
0x188        A_CT_NULL        RC     0          cut-through flits sent nullified on port A
0x190        B_NULLIFIED      RC     0          as A_NULLIFIED, port B
0x194        B_CT_GOOD        RC     0          as A_CT_GOOD, port B
0x198        B_CT_NULL        RC     0          as A_CT_NULL, port B
0x200-0x244  A lane counters  RC     0          one per physical receive lane 0 to 17
0x280-0x2C4  B lane counters  RC     0          one per physical receive lane 0 to 17
============ ================ ====== ========== ============================================

POOL_CAP resets to (SFB_DEPTH - 4 x NUM_STACKS) / 2 in every field, which is 24
at the default sizes. A cap larger than the pool acts as the pool size.
SKIP_INTERVAL clamps the written value, after byte strobes are applied, to
256 to 4,096, so 9,000 reads as 4,096. ERR_LIMIT 0 disables the error
trigger. IDLE_LIMIT counts flit slots of 4 cycles at 16 lanes and 8 cycles at
8 lanes.

Clearing CTRL.x_EN takes the port to DOWN at once and keeps the hop's state,
so enabling it again starts a retrain. x_RETRAIN is ignored unless the port is
ACTIVE. The state field of x_STATUS reads RETRAIN from a retrain trigger until
ACTIVE, including the wait in DOWN after a failed retrain attempt. A port
disabled during a retrain reads RETRAIN until ACTIVE. Its kept bit is 1 from
the first ACTIVE until the hop's state is cleared, and its NULL_OK bit is the
neighbor's NULL_OK as described under Nullified flits.

For codes 0x01 to 0x06, 0x08 and 0x0E, ERRLOG_DETAIL holds the 32-bit header
of the flit that raised the error. For code 0x0C it holds the sfb entry of the
oldest unacknowledged flit in bits 7 to 0 and its sequence number in bits 23
to 16, with the other bits 0 (entry 56 at sequence number 36 reads as
0x00240038). For every other code it reads 0.

ERRLOG_CODE bits 8 to 0 are read-only. Writing 1 to bit 31 clears the log and
ERRLOG_DETAIL to 0, and an error in the same cycle as the clearing write is
logged. Writes to counters are ignored with PSLVERR. An APB access takes
effect at the rising edge that ends its setup phase, and the same-cycle rules
below refer to that edge. A sideband register request is served from the
cycle after it is delivered. A neighbor keeps at most 4 register requests
outstanding on a port. irq changes in the same cycle as the register that
causes it.

An IRQ message is sent to each neighbor selected in IRQ_DEST whenever
(IRQ_STATUS and IRQ_ENABLE) being nonzero differs from the level last sent to
it, whatever IRQ_DEST bit 0 is. Changes while the message port is busy are
merged. One ERR_RPT waits per neighbor, and a newer log entry while one waits
is not reported.

IRQ_STATUS bits, for port A at bit 2k and port B at bit 2k+1: link down (k=0),
retrain (k=1), protocol error (k=2), uncorrectable or CRC failure (k=3),
elastic buffer error (k=4), fatal (k=5), sideband error (k=6). A sequence gap
sets no bit. irq is high while (IRQ_STATUS and IRQ_ENABLE) is nonzero and
IRQ_DEST bit 0 is set.

Per-hop counters, at offset 4i from the port's base:

== ============== =====================================================
i  Name           Counts
== ============== =====================================================
0  CORRECTED      symbols corrected in flits that pass the CRC check
1  CRC_FAIL       flits with a CRC failure
2  UNCORRECTABLE  flits the RS check could not correct
3  NAK_SENT       NAKs sent
4  NAK_RCVD       NAKs received in the window, not those outside it
5  REPLAYS        replays started (NAK or timeout)
6  TIMEOUTS       replay timer expiries
7  RETRAINS       retrains started
8  DUPLICATES     duplicate flits dropped
9  PROTO_ERR      protocol errors
10 FLITS_RX       payload flits committed
11 FLITS_TX       payload flits sent for the first time
12 SKIP_DEL       skip sets deleted by the elastic buffer
13 SKIP_INS       skip sets inserted by the elastic buffer
14 EB_ERR         elastic buffer overflows and underflows
15 DROPPED        flits discarded at link down
== ============== =====================================================

The counters at 0x180 to 0x198 behave like the per-hop counters.

Lane counters count, per physical receive lane, the words in error seen
during lane tests plus the symbols counted in CORRECTED that were carried on
that lane. A lane test adds its errors only when training takes its result,
so a test cut short by a disable, a TRN_DOWN, a link down or a receive reset
adds nothing. Flit byte p is carried on beat lane (p mod 64) / 4, which is
logical lane L at 16 lanes and logical lane L mod 8 at 8 lanes, and the lane
map of the last training gives the physical lane. For example at 16 lanes
with a straight map, a corrected byte 70 counts on physical lane 1. Counters are 32 bits and saturate at all ones. A read returns the value
and clears it (RC). An event in the same cycle as the clearing read is counted
after it, so the counter then holds 1.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

========================================== ==========================================
Requests meeting                            Outcome
========================================== ==========================================
APB and one or both sidebands on any        Served one per cycle, APB first, then
register in one cycle                       sideband A, then sideband B. Each sees the
                                            effect of those before it.
W1C write and a new event on one status     The bit stays set.
bit in one cycle
Counter read and its increment in one       The read returns the old value and the
cycle                                       counter then holds 1.
Register write and a hardware update of     The write wins for that cycle, the update
the same RW field                           is lost. No RW field is updated by hardware.
ACK freeing an entry while a commit         Both take effect. A freed entry can be
enters the same stack queue                 allocated again from the next cycle on.
ACK and a replay read of a flit it covers   The read is not stopped, although an ACK
in one cycle                                is otherwise applied before the slot
                                            decision of the cycle in which it is
                                            accepted. The flit goes out once more and
                                            the receiver drops it as a duplicate. Its
                                            store-and-forward entry, like that of any
                                            flit being read, is not written again
                                            until the read has finished.
NAK and a transmit slot already chosen      The slot is taken back and the replay
                                            fills it, unless its first beat has
                                            already entered the transmit pipeline.
                                            Such a flit or NOP goes out whole ahead of
                                            the replay. With the NAK accepted in cycle
                                            t, these are the slots whose first beat is
                                            on x_tx_data by cycle t + 1 at 16 lanes,
                                            or whose first word is there by cycle t at
                                            8 lanes. The NAK is applied before the
                                            slot decision of cycle t.
NAK while the store-and-forward read port   The first replay read waits for the read
is busy                                     port. It issues in the cycle after the NAK
                                            is accepted when the port is free, and at
                                            most 4 cycles after it otherwise.
Credit count received and a payload flit    The flit is sent only if the old count
sent of the same stack in one cycle         allowed it. The new count applies from the
                                            next cycle.
Credit grant and commit of the same stack   Both take effect. The invariants of Credits
in one cycle                                hold at every cycle.
LP_REQ from both neighbors in one cycle     Treated as both pending. Order is free.
CT_CTRL write while a cut-through flit      The flit ends as it started. The new
is on the wire                              enable applies from the next flit
                                            boundary of the transmit port.
========================================== ==========================================

Targets and how they are measured
---------------------------------

Forwarding latency is counted in clk cycles from the x_rx_clk edge that
samples the receive word in which the flit's first beat is complete on every
used lane, to the clk edge at which the first beat of the same flit is on
x_tx_data. Lane skew and bit offsets delay that word and are not counted. The
deskew stages are counted. The limits below hold at 16 lanes, at 8 lanes and
with the two hops at different widths.

============================================================= =====
Case (empty queues, elastic buffer at nominal fill)           Limit
============================================================= =====
clean flit, any transmit slot phase                           24
clean flit meeting a skip set on receive or transmit          28
flit with a corrected codeword, and flits waiting behind it   36
============================================================= =====

Replay after a NAK is bounded at 12 cycles from the cycle the retimer accepts
the flit that carries the NAK to the cycle the replayed flit's first beat is
on x_tx_data, at 16 and at 8 lanes. Acceptance follows the last beat of that
flit through the receive path, so at the ports the bound is 26 cycles at 16
lanes and 32 cycles at 8 lanes, counted like the forwarding latency from the
receive word in which the NAK flit's first beat is complete.

Throughput: with four stacks saturating both directions, at +200 and at -200
ppm on both receive clocks, at least 97 percent of transmit flit slots carry
payload over 50,000 flits, with neighbor round trips of 12 flit times on port
A and 35 on port B.

The elastic buffer absorbs a clock offset of up to 900,000 / N ppm at a skip
interval of N beats, at every depth and at 16 and 8 lanes:

================ ==================
SKIP_INTERVAL    Largest offset
================ ==================
256              3,515 ppm
1,024 (default)  879 ppm
2,048            439 ppm
4,096            219 ppm
================ ==================

Cut-through mode
----------------

In store-and-forward mode, the default, a flit goes out on the other port
only after its verdict and commit. In cut-through mode the transmit port may
start a flit while the flit is still arriving on the other port, and decides
at its last beat whether it goes out good or nullified. CT_CTRL.AB_EN turns
the mode on for the direction A to B, sent on port B, and BA_EN for B to A,
sent on port A. Nothing else changes. Every flit is still checked, decided,
stored, acknowledged upstream only once it is in the store-and-forward
buffer, and kept for replay. The neighbor sees the same good flits, in the
same order and with the same sequence numbers, as in store-and-forward mode,
and in between some nullified flits that carry only ACK, NAK and credit
fields.

Start rules
~~~~~~~~~~~

The transmit port of the direction X to Y may start a flit that is arriving
on port X as a cut-through flit only when all of these hold at its start:

* the mode is on for the direction and the neighbor on port Y has sent
  NULL_OK = 1,
* nothing else can use the slot: no replay is pending or running, no flit is
  chosen or held in a flit buffer, and no stack queue holds a flit that the
  round robin could pick (a stack without downstream credit does not count),
* no earlier flit of the direction is still undecided in the landing storage,
  and the stack queue of the arriving flit is empty,
* the stack ID in the arriving header has a downstream credit, where a
  cut-through flit still on the wire counts as using one, and the replay
  ring has a free slot.

Beats are contiguous within a flit on receive and on transmit, and skip sets
go only between flits. The start is therefore fixed by one rule: the last beat
must reach the stage in which the transmitter finalizes the CRC field no
earlier than the flit's decision. To line the start up, the transmitter may
hold back a NOP and send one-beat skip sets instead, as it already does in
store-and-forward mode at 8 lanes. The start depends on the receive width of
the other port as well. A flit that arrives at 8 lanes and is sent at 16
arrives at half the pace it is sent, so its start is lined up with the
arrival of its last beat and comes later than for a flit arriving at 16
lanes. Such a flit is still cut through, because that gives a lower latency
than store-and-forward. The flit goes out with the next sequence number of
the hop, the current ACK and credit fields, and the header delta applied to
its CRC, like any new flit.
No other new flit is chosen until its last beat, because the sequence
number and replay ring slot of the next flit depend on how the cut-through
flit ends. A NAK still starts a replay as usual. If the NAK comes before the
first beat of the cut-through flit has reached x_tx_data, the slot is taken
back as for any other flit (see Concurrent requests) and nothing goes out
nullified. Otherwise the flit is nullified at its last beat. Either way the
flit, once kept, goes out later from its stack queue.

The transmitter reads the beats through the store-and-forward buffer's read
port as they are written into the landing storage, while that port has no
other read. A read of a landing slot that is not decided yet applies no
patch record, because the record in place still belongs to the slot's
previous flit. A beat that cannot be delivered in time goes out as zeros,
and the flit is then nullified.

Last beat
~~~~~~~~~

A cut-through flit is sent good only if all of these hold:

* it was committed and kept with no correction, under the stack ID it was
  started with,
* every beat reached the transmitter in time, and
* no NAK, replay timeout, retrain, link down or low-power entry of the
  transmit hop came while it was sent.

A good cut-through flit carries the linear CRC update alone. It counts
exactly like a flit sent from its stack queue: it takes the sequence number,
a downstream credit and the round robin deficit, and it is pushed on the
replay ring with its store-and-forward entry. That entry never enters its
stack queue.

Every other cut-through flit is nullified. Its CRC field is the complement of
a CRC that the transmitter computes over the bytes it actually sent, which
may be uncorrected or zero-filled. It is never derived from the incoming CRC
field, because that field may itself be nullified and its complement would
then be a valid CRC. A nullified flit changes nothing in the transmitter: the
sequence number, credits, deficit and replay ring stay as they were.

A kept flit that can still go out good, one kept with no correction under the
stack ID it was started with and received with contiguous beats, is held out
of its stack queue from its commit until the last beat of its cut-through
copy. If that copy is nullified, the flit then joins its queue ahead of every
later flit of its stack and goes out from there as usual. This keeps the
order of the stack, because the start rules leave its queue empty. Any other
kept flit joins the tail of its queue at its commit, since that queue may
already hold earlier flits of its stack.

For example, with AB_EN set and port B sending NOPs, a payload flit of stack
2 arrives on port A with a symbol error in its payload. Port B starts it with
seq 42. The flit is corrected and kept, but port B has sent the uncorrected
bytes, so it nullifies the flit at its last beat and counts it in B_CT_NULL.
Being corrected, the flit joined the stack 2 queue at its commit. After the
nullified copy it goes out from there as a store-and-forward flit, again with
seq 42 and with the corrected bytes. Had the correction changed its stack ID
to 1, it would have joined the stack 1 queue behind any flits of stack 1
waiting there, for example while stack 1 has no downstream credit.

Mode changes and resets
~~~~~~~~~~~~~~~~~~~~~~~

A write of CT_CTRL takes effect at a flit boundary of the transmit port, so a
flit on the wire ends in the mode it started in. A retrain, link down or
reset of either hop in the middle of a cut-through flit nullifies it, or
stops the transmit port where that event already stops it. For low-power
entry, a cut-through flit on the wire counts as a flit the retimer holds, so
the entry check fails.

Counting
~~~~~~~~

=============== ==============================================================
Counter         Counts
=============== ==============================================================
x_CT_GOOD       cut-through flits sent good on port x, which FLITS_TX counts
                as well
x_CT_NULL       cut-through flits sent nullified on port x. FLITS_TX counts
                the flit when it later goes out from its stack queue.
x_NULLIFIED     nullified flits received on port x, from the neighbor
=============== ==============================================================

Latency
~~~~~~~

Every target under Targets holds in both modes. With cut-through on, a clean
flit with empty queues should take at most 18 cycles at 16 lanes and 20 at 8
lanes, at every transmit slot phase, counted like the forwarding latency.
