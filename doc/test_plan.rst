Test plan
=========

Meuse-RT is checked in simulation at two levels. Each unit runs in its own
testbench against stubs and a testbench reference of its rules (tb_lrx,
tb_sfb, tb_txs, tb_trn, tb_lpc, tb_sb, tb_rxeb and the others listed in
``dv/tests``), and mrt_top runs in tb_top and tb_fwd between two behavioral
link partners, where a reference model checks delivery, order and credits
end to end. The bound checkers in ``dv/chk`` hold the assertions of each
unit and run in every testbench that contains the unit. SymbiYosys proves the
core properties of mrt_lrx, mrt_rply, mrt_sfb and mrt_rxeb. Expected values
come from the interface specification, the reference model or the reedsolo
vectors, never from the RTL.

Cover points
------------

Every case the plan asks for is a ``cover property`` in the bound checker
named in its row, labelled with the name in the first column, in a block of
its own at the end of the checker. A point is counted in every instance of
its checker, so a unit testbench and the top level can both hit it. The
counts come from the ``make test`` runs built with Verilator
``--coverage-user`` and read from the coverage data files with
``verilator_coverage``. A point that no run hits fails the plan. A point
that can't be hit is taken out of the table with its reason (see the end of
this section).

Some points need a cause that the unit does not put on a port, such as the
trigger that started a retrain or the event that woke the retimer. There the
checker keeps the age of each candidate event and counts the point only when
its own event is the one of the few cycles before, so an ambiguous case
counts for no trigger. A correction counts for the header fields when its
byte list names header byte 1 or 2 (ACK field) or byte 2 or 3 (credit
field) and the flit's field is then taken.

The runs column names up to three runs that hit the point, those with the
most hits first. It was measured on a selection of the ``make test`` runs
picked for the points (32 unit runs, 16 tb_fwd runs and 7 tb_top runs), not
on the whole set, so other runs may hit a point as well.

Errors
~~~~~~

There is one point per row of the error table of the interface
specification, in its order, and one for the duplicate.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_err_crc``
     - CRC failure (log code 0x01)
     - mrt_lrx_chk
     - tb_fwd/fix_ack, tb_lrx/default, tb_fwd/fix_credit
   * - ``cp_err_uncorrectable``
     - RS errors beyond correction (0x02)
     - mrt_lrx_chk
     - tb_lrx/default
   * - ``cp_err_gap``
     - sequence gap (0x03)
     - mrt_lrx_chk
     - tb_lrx/no_credit, tb_lrx/stacks3_bad_stack, tb_lrx/default
   * - ``cp_err_no_credit``
     - payload without credit (0x04)
     - mrt_lrx_chk
     - tb_lrx/no_credit
   * - ``cp_err_type``
     - unknown type (0x05)
     - mrt_lrx_chk
     - tb_lrx/unknown_type
   * - ``cp_err_stack``
     - stack ID at or above NUM_STACKS (0x06)
     - mrt_lrx_chk
     - tb_lrx/stacks3_bad_stack
   * - ``cp_err_ack_window``
     - ACK or NAK outside the window (0x07)
     - mrt_rply_chk
     - tb_txs/faults16
   * - ``cp_err_credit_window``
     - credit count outside the window or credit stack at or above NUM_STACKS (0x08)
     - mrt_lrx_chk
     - tb_lrx/credit_fields, tb_lrx/stacks3_bad_stack
   * - ``cp_eb_overflow``
     - elastic buffer overflow (0x09)
     - mrt_rxeb_chk
     - not measured
   * - ``cp_eb_underflow``
     - elastic buffer underflow (0x0A)
     - mrt_rxeb_chk
     - not measured
   * - ``cp_err_lane_loss``
     - lane loss (0x0B)
     - mrt_trn_chk
     - tb_trn/triggers, tb_fwd/lane_loss_detect, tb_fwd/retrain_rx_reset_a
   * - ``cp_err_no_progress``
     - retrains without progress, link down with a fatal error (0x0C)
     - mrt_trn_chk
     - tb_fwd/link_down, tb_trn/limit
   * - ``cp_err_sb_crc``
     - sideband message CRC failure (0x0D)
     - mrt_sb_chk
     - tb_sb/flip_s2, tb_top/sb_errors
   * - ``cp_err_nop_behind``
     - NOP sequence number behind E (0x0E)
     - mrt_lrx_chk
     - tb_lrx/nop_behind
   * - ``cp_err_early_close``
     - closing beat too early (0x0F)
     - mrt_lrx_chk
     - tb_lrx/early_back_to_back, tb_lrx/early_random, tb_lrx/early_outages
   * - ``cp_err_duplicate``
     - duplicate payload flit dropped
     - mrt_lrx_chk
     - tb_lrx/gaps_duplicates, tb_lrx/default, tb_lrx/unknown_type

Retrain triggers
~~~~~~~~~~~~~~~~

A retrain start counts only when the hop was ACTIVE and the trigger's own
event is the one just before it. The error and idle points also need the
count or the silence to have reached ERR_LIMIT or IDLE_LIMIT.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_retrain_err_limit``
     - NAKs sent, NAKs received and timeouts since the last progress reach ERR_LIMIT
     - mrt_trn_chk
     - tb_trn/triggers
   * - ``cp_retrain_idle``
     - no good flit for IDLE_LIMIT flit slots
     - mrt_trn_chk
     - tb_trn/triggers
   * - ``cp_retrain_lane_detect``
     - a used receive lane loses its detect status
     - mrt_trn_chk
     - tb_trn/triggers
   * - ``cp_retrain_align_lost``
     - the receive front end loses alignment, a reset of x_rx_rst_n included
     - mrt_trn_chk
     - tb_fwd/retrain_rx_reset_eb16, tb_top/rx_reset_a, tb_top/rx_reset_b
   * - ``cp_retrain_ctrl``
     - software writes CTRL.x_RETRAIN
     - mrt_trn_chk
     - tb_trn/limit, tb_trn/retrain
   * - ``cp_retrain_nbr_detect``
     - the neighbor sends TRN_DETECT
     - mrt_trn_chk
     - tb_trn/triggers, tb_trn/limit, tb_trn/retrain

Low power
~~~~~~~~~

There is a point for each way through the handshake and for each wake
source. A lone decline is put down to a payload flit when the waiting
neighbor committed one in the 8 cycles before it, and to the timeout
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_lp_enter``
     - LP_ENTER to both neighbors after both confirmations
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2, tb_fwd/lp_wake_detect
   * - ``cp_lp_decline_timeout``
     - a lone request declined at LP_CFG.TIMEOUT
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_decline_payload``
     - a lone request declined by a payload flit from the waiting neighbor
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_decline_disabled``
     - a request declined with CTRL.LP_EN clear
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_decline_check``
     - both requests declined because a buffer, replay ring or hop was not quiet
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_cancel_abort``
     - LP_CANCEL after an LP_ABORT
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_cancel_check``
     - LP_CANCEL after both confirmations because the second check failed
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_wake_msg_a``
     - wake by LP_WAKE from neighbor A
     - mrt_lpc_chk
     - tb_fwd/lp_wake_detect, tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_wake_msg_b``
     - wake by LP_WAKE from neighbor B
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_wake_reg``
     - wake by a write of CTRL.WAKE
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2
   * - ``cp_lp_wake_hop``
     - wake by a hop that left LOW_POWER on its own (TRN_DETECT from its neighbor)
     - mrt_lpc_chk
     - tb_lpc/seed1, tb_lpc/seed2, tb_fwd/lp_wake_detect

Resets
~~~~~~

Each reset asserted alone while payload flits were committed on either port
in the 1,024 cycles before it.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_reset_a_rx``
     - a_rx_rst_n alone in mid-traffic
     - mrt_top_chk
     - tb_fwd/retrain_rx_reset_a
   * - ``cp_reset_b_rx``
     - b_rx_rst_n alone in mid-traffic
     - mrt_top_chk
     - tb_fwd/retrain_rx_reset_b, tb_fwd/retrain_rx_reset_eb16
   * - ``cp_reset_core``
     - rst_n alone in mid-traffic
     - mrt_top_chk
     - tb_fwd/reset

Flow control, replay and correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The credit points compare the last credit count each transmitter accepted
with its first transmissions per stack since the hop was cleared.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_credit_out_s0``
     - stack 0 holds a queued flit and no downstream credit while another stack's flit is sent
     - mrt_txs_chk
     - tb_txs/credit_starved, tb_fwd/range_skip256, tb_fwd/range_high
   * - ``cp_credit_out_s1``
     - the same for stack 1
     - mrt_txs_chk
     - tb_txs/credit_starved, tb_fwd/stall, tb_fwd/range_skip256
   * - ``cp_credit_out_s2``
     - the same for stack 2
     - mrt_txs_chk
     - tb_txs/credit_starved, tb_fwd/range_skip256, tb_fwd/range_high
   * - ``cp_credit_out_s3``
     - the same for stack 3
     - mrt_txs_chk
     - tb_txs/credit_starved, tb_fwd/range_skip256, tb_fwd/range_skip4096
   * - ``cp_sfb_full``
     - every store-and-forward entry occupied
     - mrt_sfb_chk
     - tb_fwd/link_down, tb_fwd/retrain_err_limit, tb_sfb/d64s4_slowpop_s5
   * - ``cp_sfb_read_own_copy``
     - a landing read in flight while the RAM copy of its own flit is written
     - mrt_sfb_chk
     - tb_fwd/link_down_busy, tb_fwd/errors, tb_fwd/random1
   * - ``cp_sfb_free_near_read``
     - an entry freed while a read of it is in flight or in the cycle after
     - mrt_sfb_chk
     - tb_fwd/link_down_busy, tb_fwd/link_down_arrivals
   * - ``cp_nak_replay_wrap``
     - a NAK accepted while the replay in progress still has to cross from sequence number 255 to 0
     - mrt_rply_chk
     - tb_txs/depth128_full, tb_txs/faults16, tb_txs/depth32_full
   * - ``cp_fix_hdr_ack``
     - a corrected header byte in the ACK field of a flit whose ACK is then taken
     - mrt_lrx_chk
     - tb_lrx/corrected_header, tb_fwd/fix_ack, tb_fwd/fix_credit
   * - ``cp_fix_hdr_credit``
     - a corrected header byte in the credit field of a flit whose credit count is then accepted
     - mrt_lrx_chk
     - tb_lrx/corrected_header, tb_fwd/fix_credit
   * - ``cp_hold_clean``
     - a landing flit that holds the other port is decided and kept
     - mrt_lrx_chk
     - tb_lrx/back_to_back, tb_lrx/corrected, tb_lrx/default
   * - ``cp_hold_dropped``
     - a landing flit that holds the other port is decided and dropped
     - mrt_lrx_chk
     - tb_lrx/corrected, tb_lrx/default
   * - ``cp_hold_nop_held``
     - a slot boundary under a hold takes a skip set where a NOP could start
     - mrt_txs_chk
     - tb_txs/hold8_odd, tb_txs/hold8, tb_txs/hold16
   * - ``cp_hold_ack_news``
     - a NOP starts for ACK or credit news after a hold that ended without a flit
     - mrt_txs_chk
     - tb_txs/hold8_odd, tb_txs/hold8, tb_txs/hold_faults8

Nullified flits
~~~~~~~~~~~~~~~

A nullified flit carries the complement of its CRC. Every port takes it
whatever the mode, drops it without a NAK and uses only its ACK, NAK and
credit fields, unless its type is reserved. The tb_lrx runs nullified,
nullified_random, nullified_back_to_back, nullified_vectors and
nullified_outages mix such flits with good, bad, corrected and duplicate ones
(the vectors run complements the CRC field of each zlib vector). tb_trn
null_ok and the NULL_OK checks added to the other tb_trn scenarios cover the
capability bit, and tb_csr the new status bit and counters. The runs column
of these points was measured on the five nullified runs of tb_lrx alone,
built with coverage, and not on the selection used for the rest of the
table.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_nullified``
     - a nullified payload flit or NOP decided
     - mrt_lrx_chk
     - tb_lrx/nullified_back_to_back, tb_lrx/nullified_outages, tb_lrx/nullified_random
   * - ``cp_nullified_nak``
     - a nullified flit whose NAK bit is taken
     - mrt_lrx_chk
     - tb_lrx/nullified_back_to_back, tb_lrx/nullified_outages, tb_lrx/nullified_random
   * - ``cp_nullified_reserved``
     - a nullified flit of a reserved type, dropped with its fields ignored
     - mrt_lrx_chk
     - tb_lrx/nullified_outages, tb_lrx/nullified_random, tb_lrx/nullified
   * - ``cp_nullified_fixed``
     - a nullified flit recognised by the linear CRC update after correction
     - mrt_lrx_chk
     - tb_lrx/nullified_back_to_back, tb_lrx/nullified_outages, tb_lrx/nullified_random

Cut-through transmit start
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tb_txs ct runs put a landing model in front of mrt_txs. Each payload
flit lands beat by beat, streams to the read port while mrt_txs asks for it,
holds the port from two cycles after its beat 0 until its decision, and is
decided 2 cycles after its closing beat (11 for a corrected one), and held
out of its queue while the stream is on unless it was corrected. The flit
lands at the width of the port unless ``+land_lanes`` sets the other one,
and ``+ct_lat_least`` requires the least latency from landing to the take
of the copy's beat 0. With ``+ct_bad_pct`` a share of the flits
is corrected (the streamed bytes differ from the kept flit), fails its CRC
(not kept) or loses one stream beat. The testbench takes a copy with the CRC
of its bytes as the next first transmission and a copy with the complement
as nothing, and expects the kept flit of a nullified copy to go out again
from the head of its queue with the same sequence number. mrt_txs_chk
recomputes the CRC field of every copy on its way to mrt_ftx, and
a_ct_event_spoils requires a nullified copy after any NAK, replay timeout or
replay start from its first beat on, the cycle that loads beat 3 included.

The ct_meet runs (``+ct_meet_pct=50``) model a corrected flit that is
decided just as the flit behind it starts to stream. In half the streams
the testbench commits a flit straight to the empty queue of another stack
with credit, so that it shows in the cycle the stream's beat 0 reaches
mrt_txs or up to two cycles later, and that stream is held by the far
receiver only from four cycles after its beat 0 landed. A run fails when a
NOP starts after such a flit showed and before it went out, when the flit
takes more than 5 cycles at 16 lanes or 11 at 8 lanes from its queue to its
first beat, or when fewer than 20 of these flits met a stream that was still
pending. mrt_txs_chk a_ct_gives_way requires the round robin to choose a
queued flit with credit whenever the stream does not own the slot, and
a_ct_rejoin_no_pop forbids a choice in the cycle a held flit rejoins its
queue. ct_meet16, ct_meet8 and ct_meet8to16 failed on the RTL before the
slot lock of mrt_txs, each on a NOP started one cycle after the flit showed.
The tb_sfb ct
runs drive txs_ct_want from a transmit model that arms now and then, gives
streams up and settles decided copies good or not. Like mrt_txs, it gives
up an undecided stream while the queue of the stack in the streamed header
holds a flit. They check every stream beat against the receive beat of the
cycle before, the decision flags against the model's decision, the queues
against a held entry, and its return at the queue head, once at a live flush
as well. The model holds only a clean decision and queues every other kept
flit at once. In the ct_restack runs, 40 % of kept flits arrive corrected
with another stack in their header, so a stream flit can be moved to a stack
whose queue already holds flits. The testbench counts those cases and fails
if there are none (ct_restack_d64s4_s35 has 6 and ct_restack_d16s2_s36 has
9), and the order of each stack is checked as the queues are read. The
runs column of the mrt_txs_chk points was measured on four tb_txs ct runs
alone, built with coverage, except for cp_ct_event_at_last, which was
measured on every tb_txs run. That of the mrt_sfb_chk points was measured the
same way on the seven tb_sfb ct runs, after the fix of the rejoin order.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_ct_good``
     - a cut-through copy passes at its last beat and is pushed on the ring
     - mrt_txs_chk
     - tb_txs/ct16, tb_txs/ct_faults16, tb_txs/ct8
   * - ``cp_ct_null``
     - a cut-through copy is nullified at its last beat
     - mrt_txs_chk
     - tb_txs/ct16, tb_txs/ct_faults16, tb_txs/ct8
   * - ``cp_ct_event_at_last``
     - a NAK, timeout or replay start in the cycle that loads beat 3 of a copy
     - mrt_txs_chk
     - tb_txs/ct_faults16, tb_txs/ct_link_down, tb_txs/ct16
   * - ``cp_ct_good_far8``
     - a copy of a flit landing at 8 lanes passes on a port at 16 lanes
     - mrt_txs_chk
     - tb_txs/ct_clean8to16, tb_txs/ct8to16 (the only ones of a full tb_txs
       run with coverage, measured apart from the rest of this table)
   * - ``cp_ct_gives_way``
     - a stream that does not own the slot yet ends for a flit the round
       robin chooses
     - mrt_txs_chk
     - tb_txs/ct_meet16, tb_txs/ct_meet8to16, tb_txs/ct_meet8, tb_txs/ct_credit
       (measured apart from the rest of this table, on the 17 tb_txs ct runs)
   * - ``cp_ct_front``
     - a held entry goes back to the head of its queue
     - mrt_sfb_chk
     - all seven tb_sfb ct runs
   * - ``cp_ct_front_later``
     - the same ahead of a flit of its stack committed meanwhile
     - mrt_sfb_chk
     - tb_sfb/ct_d64s4_s30, tb_sfb/ct_d64s4_flush_s33, tb_sfb/ct_d16s1_s34,
       tb_sfb/ct_restack_d64s4_s35, tb_sfb/ct_restack_d16s2_s36
   * - ``cp_ct_moved_behind``
     - a stream flit kept under another stack than its header, whose queue
       holds a flit, is queued and not held
     - mrt_sfb_chk
     - tb_sfb/ct_restack_d64s4_s35, tb_sfb/ct_restack_d16s2_s36
   * - ``cp_ct_rejoin_taken``
     - a flit taken from its queue in the cycle after it rejoined
     - mrt_sfb_chk
     - tb_sfb/ct_d64s4_s30, tb_sfb/ct_d64s4_lanes8_s31, tb_sfb/ct_d64s4_busy_s32,
       tb_sfb/ct_d16s1_s34, tb_sfb/ct_restack_d64s4_s35,
       tb_sfb/ct_restack_d16s2_s36
   * - ``cp_ct_settled_good``
     - a held entry left out of its queue for good after a good copy
     - mrt_sfb_chk
     - all seven tb_sfb ct runs

Elastic buffer
~~~~~~~~~~~~~~

These points and the two elastic buffer rows of the error table are kept in
the elastic buffer checker, which was rewritten with them, so their runs
were not measured with the rest of this table.

The tb_rxeb wake runs (d4_wake, d8_wake, d16_wake and their half-rate
forms) stop reading, then the writer and its clock, and resume reading at
every offset from 6 cycles before to 8 cycles after the first write of the
new period. mrt_rxeb_chk a_rd_stopped_below_band_in_pause requires a stopped
read side to be below the low mark once the write pointer has stood still
for 12 cycles, and a_read_age_max catches a beat from before the pause.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_eb_delete``
     - a skip set deleted above the high watermark
     - mrt_rxeb_chk
     - not measured
   * - ``cp_eb_insert``
     - a skip set delivered twice below the low watermark
     - mrt_rxeb_chk
     - not measured
   * - ``cp_eb_skip_after_last_low``
     - a skip set right behind a flit's last beat at the low watermark
     - mrt_rxeb_chk
     - not measured

Lanes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_skew_max``
     - deskew with two words between the earliest and the latest lane, which takes more than 32 UI of skew (the limit is 64 UI)
     - mrt_rxln_chk
     - tb_fwd/latency_eb16, tb_top/skew_max, tb_top/reversed
   * - ``cp_reversal_spare``
     - an active hop whose receive map is reversed and carries a logical lane on spare lane 16 or 17
     - mrt_trn_chk
     - tb_top/reversed, tb_trn/reversal

Parameter ends
~~~~~~~~~~~~~~

Each end of each parameter range, counted in a unit that has the parameter
while a flit passes through it: a flit kept in mrt_sfb, a descriptor pushed
into mrt_rply or mrt_txs, a good flit received at mrt_top for the elastic
buffer depth. The skip interval points take the acting SKIP_INTERVAL at
mrt_txs.

.. list-table::
   :header-rows: 1
   :widths: 26 44 14 16

   * - Cover point
     - Shows
     - Checker
     - Runs that hit it
   * - ``cp_param_stacks_1``
     - NUM_STACKS 1
     - mrt_sfb_chk
     - tb_sfb/d16s1_mixed_s16
   * - ``cp_param_stacks_4``
     - NUM_STACKS 4
     - mrt_sfb_chk
     - tb_fwd/range_skip256, tb_fwd/retrain_rx_reset_eb16, tb_fwd/range_skip4096
   * - ``cp_param_sfb_16``
     - SFB_DEPTH 16
     - mrt_sfb_chk
     - tb_sfb/d16s1_mixed_s16
   * - ``cp_param_sfb_64``
     - SFB_DEPTH 64
     - mrt_sfb_chk
     - tb_fwd/range_skip256, tb_fwd/retrain_rx_reset_eb16, tb_fwd/range_skip4096
   * - ``cp_param_rply_32``
     - RPLY_DEPTH 32
     - mrt_rply_chk
     - tb_txs/depth32_full
   * - ``cp_param_rply_128``
     - RPLY_DEPTH 128
     - mrt_rply_chk
     - tb_fwd/range_skip256, tb_fwd/retrain_rx_reset_eb16, tb_txs/depth128_full
   * - ``cp_param_eb_4``
     - EB_DEPTH 4
     - mrt_top_chk
     - tb_top/eb4_width8_both
   * - ``cp_param_eb_16``
     - EB_DEPTH 16
     - mrt_top_chk
     - tb_fwd/range_skip256, tb_fwd/range_skip4096, tb_fwd/retrain_rx_reset_eb16
   * - ``cp_param_skip_256``
     - SKIP_INTERVAL 256
     - mrt_txs_chk
     - tb_txs/default, tb_txs/nak_sweep16, tb_txs/faults16
   * - ``cp_param_skip_4096``
     - SKIP_INTERVAL 4,096
     - mrt_txs_chk
     - tb_fwd/range_skip4096, tb_txs/latency16

Points taken out
~~~~~~~~~~~~~~~~

No point of the plan has been taken out. Every point above was hit in the
measurement except the five elastic buffer points, whose runs were not
measured.

Latency and replay at the ports
-------------------------------

tb_fwd times flits at the ports of mrt_top as the specification counts its
targets, from the receive word in which a flit's first beat is complete to
the clk edge at which the first beat of the outgoing flit is on x_tx_data.
At 8 lanes a beat takes two words, and the testbench dates a flit by the
second, on receive and on transmit alike. The runs below cover the 8-lane
latency at the ends of the elastic buffer depth, the replay bound, and the
flow of ACKs and credits while a neighbor replays a long run of flits the
retimer already holds.

The slot phase of a flit is the beat time in which it arrives, counted
back from the next start of a flit or skip set on the transmit port, so
phase 3 is the last beat time before a slot starts and phase 0 the first
one after it. At the end of every latency_*, land_phase_*, fix_latency*,
ct_flow*, ct_phase*, ct_fix_single* and ct_fix_latency* run the log gives
one line per mode, transmit port and class (clean, skip set met, corrected,
behind a correction) with the limit checked and, at each of the 4 phases,
the best and worst latency and the number of flits. A phase reads ``none``
where no flit was measured. For example::

  latency by slot phase, cut-through, port B, 16 lanes, clean, limit 18, best to worst: 0: 16 to 16 (183 flits) 1: 14 to 15 (190 flits) 2: 14 to 15 (162 flits) 3: 14 to 17 (187 flits)

The mode is the one the test had set while the flits were measured, so
ct_flow gives lines of both modes. Only the first 10 latency failures
of a run are printed one by one, and each latency check then gives its
count of flits over the limit.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Run
     - Checks
     - Limit
   * - land_phase_width8_skew0, land_phase_width8_skew_max
     - Clean flits at low load at 8 lanes and EB_DEPTH 8, at zero and at
       the largest skew, with at least 20 flits at each of the 4 slot
       phases on both ports. Each flit at E holds the port it goes to while
       it lands, so these runs time the hold of mrt_txs. CORRECTED,
       UNCORRECTABLE, CRC_FAIL and NAK_SENT must stay at 0 on both ports.
     - 24 and 28 cycles
   * - latency_eb4_width8, latency_eb16_width8
     - Clean flits at low load at 8 lanes and EB_DEPTH 4 and 16, both hops
       at the largest skew, the receive clocks at +300 and -300 ppm, at
       each of the 4 slot phases and with a skip set met.
     - 24 and 28 cycles
   * - fix_latency_width8
     - Both neighbors at 8 lanes send bursts of 8 flits, every second one
       led by a flit with one or two symbol errors in each of two codewords,
       and three single flits after each burst. Corrected flits, the flits
       waiting behind them and the clean flits are timed apart.
     - 24, 28 and 36 cycles
   * - land_phase_mixed_a8_skew0
     - As land_phase_width8_skew0, with hop A at 8 lanes and hop B at 16.
     - 24 and 28 cycles
   * - land_phase_mixed_a8_skew_max
     - As land_phase_width8_skew_max, with hop A at 8 lanes and hop B at 16.
     - 24 and 28 cycles
   * - land_phase_mixed_b8_skew0
     - As land_phase_width8_skew0, with hop B at 8 lanes and hop A at 16.
     - 24 and 28 cycles
   * - land_phase_mixed_b8_skew_max
     - As land_phase_width8_skew_max, with hop B at 8 lanes and hop A at 16.
     - 24 and 28 cycles
   * - fix_latency_mixed_a8_skew0
     - As fix_latency_width8, with hop A at 8 lanes and hop B at 16 and no
       skew. Neighbor B sends at most one flit per 8-lane slot, the rate
       hop A carries, so that no queue builds up in a burst.
     - 24, 28 and 36 cycles
   * - fix_latency_mixed_a8_skew_max
     - As fix_latency_mixed_a8_skew0, with both hops at the largest skew.
     - 24, 28 and 36 cycles
   * - fix_latency_mixed_b8_skew0
     - As fix_latency_mixed_a8_skew0, with hop B at 8 lanes and hop A at 16,
       and neighbor A paced.
     - 24, 28 and 36 cycles
   * - fix_latency_mixed_b8_skew_max
     - As fix_latency_mixed_b8_skew0, with both hops at the largest skew.
     - 24, 28 and 36 cycles
   * - land_offsets_mixed_a8_skew0, land_offsets_mixed_b8_skew0
     - Hop A (or B) at 8 lanes and the other at 16, no skew. The receive
       clock offsets step through several pairs inside 200 ppm (+90/+77,
       -150/+40, +10/-190 and 0/0 ppm), and the 8-lane neighbor sends single
       payload flits 72 to 78 cycles apart. Clean flits and flits meeting a
       skip set are timed at every slot phase, with at least 20 clean flits
       per phase and port, and the quiet counters must stay at 0.
     - 24 and 28 cycles
   * - land_offsets_mixed_a8_skew_max, land_offsets_mixed_b8_skew_max
     - As the zero-skew runs, with both hops at the largest skew, eight
       offset pairs, and the 8-lane hop trained again at each new pair so
       that each step starts from its own deskew and elastic buffer start.
     - 24 and 28 cycles
   * - replay_phase
     - Both neighbors drop a flit of the retimer now and then and NAK it
       while the retimer sends payload back to back. Skip sets from the
       neighbor and the clock offset walk the NAK word over the 4 cycles of
       the transmit slot. Every second round aims the drop at the next skip
       set of the interval, which the testbench predicts from the flit beats
       it counts on x_tx_data, so that the NAK word arrives just ahead of
       it. Every replay is timed. The run takes at least 200 rounds and
       needs per port at least 8 NAKs at each cycle of the slot, and at each
       cycle, over both ports, 2 NAKs with a skip set of the retimer between
       the NAK word and the replayed flit and 2 with a skip set of an
       expired SKIP_INTERVAL there. SKIP_INTERVAL is 256.
     - 26 cycles
   * - replay_phase_width8
     - The same at 8 lanes, over the 8 cycles of the slot.
     - 32 cycles
   * - dup_replay_width8
     - Both hops at 8 lanes and both neighbors saturating. Neighbor A takes
       the retimer's ACKs 100 slots late, so it holds about 100 flits the
       retimer has committed, and goes back 48, 64 and 96 flits. CRC errors
       hit the first 6 flits of the second run, flits 40 to 44 of the third
       and then 8 new flits. Three more rounds go back twice over 40 to 96
       flits at random, with 1 to 8 CRC errors at a random place in the second
       run and on new flits after it. The NAKs also reach A late, so A sends
       gaps and then replays from the dropped flit. Every flit carries the ACK
       and a credit count, so the run checks that flits leave each port at
       most 9 beat times apart (one flit slot, one slot of skip sets while a
       chosen flit is read and one skip set of the interval). While A sends
       only duplicates and all of its earlier flits have reached B, no skip
       set toward B other than one of the skip interval may go out. Neither
       neighbor may time out, and the retimer may not replay. A receiver of
       the testbench classifies every flit arriving at the retimer, and the
       DUPLICATES, CRC_FAIL and NAK_SENT counters of both ports must match it.
       The reference model checks that nothing is lost, duplicated or
       reordered. The log also gives the longest run of flits without ACK or
       credit news and the longest time from a new flit's arrival to the first
       flit naming it in its ACK, without a limit.
     - 9 beat times between flits

Register writes and requests under traffic
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Run
     - Checks
     - Limit
   * - pool_cap
     - POOL_CAP is written below what every stack holds, three times:
       0x0B0B0B0B 300 cycles after reset with both hops down, 0x06060606 as
       neighbor A reaches CONFIG, and 0x0005020B with both buffers full
       (SFB_DEPTH entries held each way) while both neighbors stall every
       stack. From 500 cycles after each write, every credit count a
       neighbor accepts, less the flits of that stack the far neighbor has
       committed, must be within 4 + the new cap, and every stack must take
       grants under it. The reference model checks delivery and credits, and
       mrt_sfb_chk a_owned_within_cap and a_grant_allowed must hold.
     - 4 + POOL_CAP
   * - sb_rate
     - Neighbor A at +200 ppm and neighbor B at +300 ppm each queue two
       batches of 8 to 12 register reads and writes at once, so that at
       least 3 request pairs leave each neighbor at its shortest message
       spacing (287 of its cycles). Every REG_CPL must carry the data and
       error bit the register table gives: ID, PARAM, reset values, values
       written back, the SKIP_INTERVAL clamp, bits the table does not name,
       and errors for unmapped and read-only addresses. mrt_csr_sbq_chk
       a_rx_rate must hold.
     - 285 cycles between requests

Transmit same-cycle rules
-------------------------

The specification's rules for an ACK or NAK that meets a transmit decision
follow the timing of the transmit pipeline. The ACK rule is checked at the
unit in tb_txs, where a stub of the sfb follows the sfb's read and allocation
timing, and its store-and-forward side is an assertion of the sfb checker,
so it holds in every run that contains mrt_sfb. The NAK take-back at
mrt_ftx and the wait for the read port have no check of their own (known
issues).

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Run or assertion
     - Checks
     - Limit
   * - tb_txs ack_at_read16, ack_at_read8
     - Every NAK, about one in 61 cycles, is followed in the next cycle by
       an ACK of the oldest flit, which meets the replay read of that flit.
       For each replay read of a flit that an ACK of the same cycle covers,
       the copy must start on the wire unless a NAK or timeout takes it back
       first, the receiver model must drop it as a duplicate, and no flit
       may be delivered twice. The entry read must not be allocated again
       before the cycle after the read's last beat pair. The stub hands out
       the most recently freed entry first, from the cycle after its free.
       The runs hold the 9-cycle limit from the NAK to the replayed flit on
       offer, as every tb_txs run does.
     - at least 20 such reads, one copy dropped and one entry allocated
       again in the first cycle allowed
   * - mrt_sfb_chk a_no_alloc_during_read, a_no_copy_during_read
     - From the request that reads pair 0 to the read of pair 1 two cycles
       later, the entry read is not allocated again, and during a RAM read
       it takes no RAM write. A landing read may overlap the RAM copy of its
       own flit (``cp_sfb_read_own_copy``). a_read_apart checks that one
       read at most is in flight.
     - every run of tb_sfb, tb_fwd and tb_top

The assertions passed in all 29 tb_sfb runs, all 25 tb_top runs and the
tb_fwd runs flow, flow_width8, stall, random1, errors, errors_width8,
nak_wrap, timeout, fresh_nak, replay_phase, replay_phase_width8, link_down,
link_down_busy and link_down_arrivals. The other tb_fwd runs have not been
run with them yet. None of these runs frees an entry inside the window. The
nearest free comes one cycle after it, when the link-down flush of
link_down_busy and link_down_arrivals frees the entry of a read that ended
just before (``cp_sfb_free_near_read``). The free in the window's last
cycle, which an ACK at a replay read gives, is reached in tb_txs against
its sfb stub, and in the mrt_sfb proof, whose cover task reaches it and
whose bmc task holds a_no_alloc_during_read there to depth 14 (known
issues). The runs columns of the two points were measured on the runs named
here, not with the rest of the cover tables.

Landing hold and transmit start phase
-------------------------------------

mrt_lrx_chk follows every flit from its beat 0 to its decision and judges
it by its header as received (bytes 0 to 3 of beat 0), against E and the
credits of each cycle, the way the specification states the hold. A flit is
at E in a cycle when that header is a payload header with a legal stack, a
granted credit and the sequence number E, the hop is active and not being
cleared, its beat 0 came in an earlier cycle and its decision is not in
this cycle. A flit still arriving stops counting 12 cycles after its beat
0. The registered lrx_hold_valid and lrx_hold_stack of the next cycle must
answer for that list. The hold checks read only the ports of mrt_lrx and E.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - mrt_lrx_chk a_hold_at_expected
     - A hold only with a flit at E in the cycle before, so never for a
       duplicate, a flit behind a gap, a NOP, an illegal stack or a stack
       without credit, nor while the hop is inactive or cleared.
   * - mrt_lrx_chk a_hold_stack
     - lrx_hold_stack is the stack in the header of the oldest flit at E
       that the hold can stand for. An older flit at E may be passed over
       only from its verdict on, and it must then be dropped (see
       a_hold_until_decision).
   * - mrt_lrx_chk a_hold_until_verdict
     - The hold stays up while a flit at E whose beats came in order waits
       for its verdict, two cycles after its closing beat. The one cycle
       excused is the cycle after the decision of a dropped flit at E,
       which may show the end of its hold even with another flit at E
       behind it.
   * - mrt_lrx_chk a_hold_until_decision
     - A flit at E that loses the hold after its verdict must be dropped at
       its decision, because only a dropped flit may end its hold at the
       verdict. A flit broken by a skip beat, a beat out of order or the
       end of the active period is dropped as malformed, and its hold may
       end at once.
   * - mrt_lrx_chk a_hold_list_room
     - The checker's own list of flits at E never overflows its 12 places.
   * - mrt_top_chk a_ftx_phase_a, a_ftx_phase_b
     - The RAM phase copy in mrt_ftx equals the phase flop of the sfb that
       its port reads (sfb_ba for port A, sfb_ab for port B) in every cycle
       out of core reset.
   * - mrt_top_chk a_ftx_take_even_a, a_ftx_take_even_b
     - At 8 lanes mrt_ftx takes a beat only in an even cycle of that RAM
       phase, the cycle after a read returns its first beat, also after a
       degrade from 16 lanes and after a retrain or reset.

The hold assertions replace a_hold_ends_at_decision, which accepted any
decision, verdict, framing break or credit change as the end of a hold and
did not check lrx_hold_stack. They first failed nullified_back_to_back,
nullified_outages and nullified_random on a_hold_until_decision, where the
RTL was at fault. mrt_lrx tested the hold gap of a nullified flit on its
corrected header, so a flit corrected into E took the hold for one cycle
from the flit at E behind it, which was then kept. With the gap tested on
the header as received, all 42 tb_lrx runs pass. Before that change the hold
and phase assertions passed the tb_fwd runs latency_skew0, latency_skew_max,
latency_eb4, latency_eb4_width8, latency_eb16, latency_eb16_width8,
land_phase_skew0, land_phase_skew_max, land_phase_width8_skew0,
land_phase_width8_skew_max, dup_replay_width8, fix_latency,
fix_latency_width8, ct_flow, ct_flow_width8, ct_errors, ct_errors_width8,
ct_hold, all eleven null_* runs, degrade8, lane_loss_detect,
lane_loss_garbage, marginal_lane, retrain_rx_reset_a, retrain_rx_reset_b,
retrain_rx_reset_eb4, retrain_rx_reset_eb16, reset, lp_reset,
lp_wake_a_width8, flow_width8, flow_eb4_width8_plus and link_down_busy, and
all 25 tb_top runs. After it, latency_skew0, land_phase_width8_skew0,
fix_latency, null_seq, null_a, null_b, null_both_width8, null_idle, ct_flow,
ct_errors, ct_nak_in_null, ct_null_upstream and dup_replay_width8 passed
again, with the same latency figures as before. The other tb_fwd runs have
not been run with them yet.

tb_lrx hold_wrap fills the pending queue of mrt_lrx with corrected flits
until the flit at E (seq 7, stack 0) waits in its last slot, and sends seq 8
on stack 1 with its header corrupted into seq 7, so that it lands in slot 0.
The run counts the cycles in which two queued flits are at E across the
wrap and fails without one. It failed a_hold_until_decision while mrt_lrx
took the stack of the lowest holding slot, and passes since the pick starts
at the head slot. The same 13 tb_fwd runs passed after that change, again
with unchanged latency figures.

Faults planted by hand in copies of mrt_lrx showed what the hold
assertions catch in tb_lrx. The first four ran against three to seven
tb_lrx runs and the last two against all 42. A hold stack tied to 0 fails
a_hold_stack in default, in_order and corrected. The credit dropped from
the hold's test fails a_hold_at_expected in no_credit. The decided queue
head left in the hold fails a_hold_at_expected in default and corrected,
and M038 fails a_hold_until_decision in default and corrected. The
arriving flit put ahead of the queue for lrx_hold_stack fails
a_hold_until_decision in corrected_back_to_back, corrected_header,
early_back_to_back and early_random, where an older flit at E of another
stack is passed over and then kept. With the 13-cycle limit taken out for
a flit whose beats stop, only the three known failing runs failed, because
no tb_lrx run stops the beats of a flit for that long. A copy of mrt_ftx
that leaves idle for training sets in the even cycle of its phase fails
a_ftx_take_even_a in tb_fwd flow_width8 and a_ftx_take_even_b in degrade8
after the degrade of hop B, and passes flow at 16 lanes.

Planted faults
--------------

``make mutants`` plants each row of ``dv/tests/mutants.tsv``, one faulty RTL
line, in its own copy of the tree and expects the run named in the row to
fail. The rows are drawn by ``scripts/mutants.py draw``, which can narrow a
draw to units (``--units``), to files (``--files``) or to the lines changed
since a commit (``--since``), and the table records the command of each
draw. M035 to M042 cover the NOP hold of mrt_lrx and mrt_txs and the start
phase of mrt_ftx. The run tb_txs hold_drops8 was added for them, because no
other run keeps holds back to back long enough for the NOP owed after a
dropped flit to matter. M047 (added by hand) takes the NAK, timeout and replay start of the
cycle that loads beat 3 out of the cut-through verdict, and
a_ct_event_spoils fails it in tb_txs ct16.

M039 lets mrt_ftx leave idle for data mode in an even cycle of the RAM
phase. mrt_trn never changes the transmit mode from 0 straight to 2, but the
port of mrt_ftx allows it, and the start must then come in an odd cycle like
any other. The tb_lane runs from_idle and from_idle8 were added for it. They
train the receiver with training sets, put the transmitter back to mode 0
for 4 to 24 cycles and then change it to 2, so the SDS starts from idle. Over
their four link-ups the change falls in even and odd cycles in turn. Every
tb_lane run checks two rules of the RAM phase without knowing its value.
Each start out of idle, of training sets or of an SDS, must reach the wire
in a cycle of the same parity as the first one, and at 8 lanes every
``ftx_beat_ready`` must come in a cycle of the same parity as the first
one. M039 breaks the first rule at 16 lanes and both at 8 lanes. M037 is
equivalent to the unit and waived (Proved properties).

M043 to M046 cover the cut-through mode and nullified flits. They were drawn
from the lines of the mrt_txs, mrt_sfb, mrt_lrx, mrt_csr and mrt_trn files
that changed since the release commit 30716e6. M045 makes a retrain leave a
cut-through copy on the wire, so the transmit side waits for a last beat
that never comes. No earlier run retrains during a copy, and the runs tb_txs
ct_retrain16 and ct_retrain8 were added for it. In every cycle after beat 0
or beat 1 of a copy was taken they start a retrain with a chance of 10 %
(``+ct_retrain_pct``), so the copy is cut before its verdict, and they fail
with fewer than 20 such retrains. M046 is equivalent to the unit and waived
(Proved properties).

Training at the ports
---------------------

A reset of x_rx_rst_n alone in any training step must bring the hop back
within a few thousand cycles, as a reset in ACTIVE does, and far below the
step timeout of 65,536 cycles. The runs below pulse
x_rx_rst_n for 1 to 60 cycles while a hop retrains under saturating traffic.
Within 20,000 cycles of the pulse the port must read ACTIVE with its neighbor
ACTIVE, and every flit the neighbor had sent before the pulse must be
acknowledged. The other hop must keep running, and at the end every flit is
delivered once and in order.

The testbench finds the training steps at the pins and on the sidebands.
LANE_TEST begins when the port sends training sets on all 18 lanes. Its window
can start no earlier than 256 cycles into the step and not before the
neighbor's training sets have arrived, which we take as the earliest start.
CONFIG begins when the port narrows its training sets to the chosen lanes, and
ALIGN when its TRN_ALIGNED goes out. The neighbors hold a TRN_DETECT that
arrives while they train until their next DETECT step, as the specification
asks of every link partner. A port that sent one to a training neighbor would
wait for the neighbor's step timeout and miss the bound. A port can send its
SDS and flits before its receiver is ACTIVE, so NAKs that reach it before it
reads ACTIVE again are left out of the replay check.

In the lane_test_cut runs the neighbor starts again from DETECT at once on
such a TRN_DETECT instead. A port disabled and enabled again in mid-training
sends one by the specification's own rules, and these runs count lanes, not
recovery time.

Lane counters count only the lane tests that complete. The channel is clean,
so every lane is good and nothing is corrected, and after a lane test that was
cut short or restarted each lane counter may hold at most 2 words for every
lane test that ended with a TRN_LANES from the port.

A lane test that is cut short and followed at once by a new one must be judged
by the new window alone. The lane_test_quick runs repeat such a cut over a
sweep of its timing, one retrain per trial, and go on after a failed trial to
print how many failed. In every trial the first TRN_LANES of the port after
the cut, as the neighbor receives it, must carry 0x3FFFF and x_RX_LANES must
read 0x3FFFF. The hop must come up at its first attempt, so the port sends one
TRN_LANES and the expected number of TRN_DETECT after the cut and the
neighbor fails no attempt. The lane counters are checked as above. T is the
cycle in which the neighbor's training sets start on all 18 lanes, and the
port's window starts about 190 cycles later.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - Covers
     - Checks
   * - retrain_rx_reset_lane_a, retrain_rx_reset_lane_b
     - Receive reset in the lane-test window
     - Neighbor A (B) starts a retrain, and 560 to 680 cycles after the
       earliest start of the port's window the receive reset of the port is
       pulsed. Two retrains per run, each checked as above.
   * - retrain_rx_reset_align_a, retrain_rx_reset_align_b
     - Receive reset at the SDS
     - The same with the pulse in the cycle in which the neighbor starts its
       SDS, when both ends have sent TRN_ALIGNED and the neighbor has the
       port's.
   * - retrain_rx_reset_steps
     - Receive reset in any step
     - Twelve retrains of hop A or B at random, two with the pulse in each of
       DETECT (after CTRL.x_RETRAIN), LANE_TEST before the window, the
       window, CONFIG, ALIGN before the TRN_ALIGNED exchange is complete and
       ALIGN at the neighbor's SDS. Each of the six points must be hit.
   * - lane_test_cut_en_a, lane_test_cut_en_b
     - Lane test cut by CTRL.x_EN
     - Four rounds. Neighbor A (B) starts a retrain, CTRL.x_EN is cleared 0
       to 1,500 cycles after the port's LANE_TEST began and set again 20 to
       2,000 cycles later. The neighbor idles its lanes meanwhile and trains
       again on the port's new TRN_DETECT. x_RX_LANES must read 0x3FFFF and
       the lane counters are checked as above.
   * - lane_test_cut_trn_down
     - Lane test cut by TRN_DOWN
     - Two rounds. Neighbor B sends TRN_DOWN 100 to 900 cycles after the
       earliest window start of port B and trains afresh after 4,096 cycles
       in DOWN. The lane counters are checked as above, and the flits on
       their way to or from hop B may be lost.
   * - lane_test_rx_reset_at_limit
     - Receive reset in the window at RETRAIN_LIMIT
     - RETRAIN_LIMIT = 1 and two rounds. Neighbor B starts a retrain, and 100
       to 900 cycles after the earliest window start b_rx_rst_n is held low
       for 20 cycles. The window starts again and no retrain is counted, so
       port B must send no TRN_DOWN, its RETRAINS must read 1 (the
       neighbor's retrain) and the hop must be back in ACTIVE within 20,000
       cycles. The lane counters are checked as above.
   * - lane_test_quick_reenable_a, lane_test_quick_reenable_b
     - Lane test cut by CTRL.x_EN and started again at once
     - 41 trials. Neighbor A (B) starts a retrain, and CTRL.x_EN is cleared
       at T+200 to T+440 in steps of 6 cycles. In the same cycle the neighbor
       trains again from DETECT, so its TRN_DETECT (kept = 1) reaches the
       port in DOWN and is held. The enable is set 300 cycles after the
       disable, and the port uses the held TRN_DETECT and enters LANE_TEST at
       once with one TRN_DETECT of its own. The port answers the neighbor's
       TRN_DETECT with SB_ACK before it sends its own, so the new window
       starts a fixed time after the disable, and the sweep moves it across
       the end of the cut window (about T+1,210).
   * - lane_test_quick_trn_down
     - Lane test cut by TRN_DOWN, new attempt after the wait
     - 21 trials. Neighbor B starts a retrain and sends TRN_DOWN 0 to 700
       cycles after the earliest window start of port B, in steps of 35, so
       that it arrives before the window can end. Both ends wait 4,096
       cycles in DOWN, and port B must then train with one TRN_DETECT. The
       flits on their way to or from hop B may be lost.
   * - lane_test_quick_rx_reset
     - Receive reset in the window, window started again
     - 41 trials. Neighbor B starts a retrain, and b_rx_rst_n is held low
       for 20 cycles from 800 to 920 cycles after the earliest window start
       of port B, in steps of 3, so the restarted window begins about when
       the cut one would have ended. Port B must send no TRN_DETECT and no
       TRN_DOWN, and its RETRAINS must read 1.
   * - rx_reset_short_active_a, rx_reset_short_active_b
     - Receive reset shorter than a clk cycle in ACTIVE
     - Seven pulses of a_rx_rst_n (b_rx_rst_n) under saturating traffic, at
       +200 ppm on hop A (-300 ppm on hop B). Each pulse takes one of seven
       places: a clk rising edge at its middle, ending 20 ps before or
       starting 20 ps after a clk rising edge, a clk falling edge at its
       middle, an x_rx_clk rising edge at its middle, ending 20 ps before an
       x_rx_clk rising edge, and x_rx_clk held low from its last falling edge
       before the pulse until 6 to 44 clk cycles after it (the pulse then at
       one of the four clk places). The width steps through 50, 400, 1,000,
       1,600, 2,150 and 2,200 ps from round to round. The read side of the
       elastic buffer and the clk side of the front end's crossings, read at
       the ports of their checkers, must be cleared on rising clk edge 1 to 3
       after the fall. The port must retrain once, reading RETRAIN until it
       is back, with RETRAINS 1 and its retrain status bit set. Within 20,000
       cycles it must be ACTIVE again with the neighbor's earlier flits
       acknowledged, after one TRN_DETECT and one TRN_LANES of 0x3FFFF. After
       every pulse the neighbor starts a retrain, whose lane test must end at
       the first attempt within 20,000 cycles with TRN_LANES and x_RX_LANES
       0x3FFFF and RETRAINS 1. The lane counters are checked as above after
       both. mrt_rxeb_chk checks reads only once the read side has been in
       reset since the write side last cleared its records, because the
       read side still reads once at the edge on which its reset falls.
   * - rx_reset_short_lane_a, rx_reset_short_lane_b
     - Receive reset shorter than a clk cycle in LANE_TEST
     - The same pulses, places and checks of the clk side in a retrain
       started by the neighbor, at -200 ppm on hop A (+300 ppm on hop B).
       The pulse falls 20 to 200 cycles into LANE_TEST, before the window,
       and 50 to 900 cycles after the earliest window start in turn. The
       port must send no TRN_DOWN and only the TRN_DETECT of the neighbor's
       retrain, and its RETRAINS must read 1. Its one TRN_LANES after the
       pulse must carry 0x3FFFF and start at least 1,272 cycles after the
       pulse, that is 256 cycles to the window and 1,024 words, less 8
       cycles for the clock offset. The hop, the later lane test and the
       lane counters are checked as in the ACTIVE runs.
   * - rx_reset_short_align_a, rx_reset_short_align_b
     - Receive reset shorter than a clk cycle in ALIGN
     - The same pulses in a retrain started by the neighbor, in turn after
       the port's TRN_ALIGNED while the exchange is not complete and at the
       neighbor's SDS, at 0 ppm on hop A (+150 ppm on hop B). The port may
       catch the SDS or retrain from DETECT once more, so it sends one or
       two TRN_DETECT in the round, one TRN_LANES of 0x3FFFF for each
       retrain after the pulse, and RETRAINS must equal its TRN_DETECT
       count. The rest is checked as in the ACTIVE runs.

Resets and lane tests cut short in the units
--------------------------------------------

These unit runs place a reset at the clock edges of a crossing, or a receive
reset or a disable in a chosen training step, more exactly than the top level
can.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - Covers
     - Checks
   * - tb_rxeb d4_rxreset_edge, d4_half_rxreset_edge, d8_rxreset_edge,
       d8_half_rxreset_edge, d16_rxreset_edge, d16_half_rxreset_edge
     - Receive reset at a clk edge
     - 40 receive resets at EB_DEPTH 4, 8 and 16, at full and half rate and
       at +300 or -300 ppm, each within 25 ps of a rising or falling edge of
       clk. The read side must be cleared on the first, second or third
       rising edge of clk and the fill must read 0 from the third. Beats
       delivered before that must be the stream in order, and the first beat
       after each restart must have the age of the set distance.
   * - tb_lane rxreset, rxreset_seed19
     - Receive reset in mid-traffic
     - mrt_ftx into mrt_rxln at 16 lanes with the receive clock shifted
       300 ps (1,700 ps) from clk. Half way through the traffic the receive
       reset falls at a random point of the clk cycle. The clk side of the
       crossing must be cleared on rising edge 1 to 3, and rxln_align_lost
       must rise and stay up until the receiver leaves data mode. The hop
       then trains again and must carry new flits intact.
   * - tb_lane rxreset8
     - The same at 8 lanes
     - As rxreset, at 8 lanes with the receive clock shifted 800 ps.
   * - tb_wrappers cdc_resets, cdc_resets_b to cdc_resets_e
     - Crossing sides reset apart
     - Twelve times on each mrt_cdc_bus lane (fast to slow and slow to
       fast), one side is reset and the other up to six of its cycles later,
       each at a random point of its cycle. A source in reset must read busy,
       only values the source held may arrive until both sides are in reset,
       and every value sent after both resets must arrive once and in order.
       The five runs differ in their random seed. A source reset just after
       a load may give two copies back to back, which the checker allows
       for three destination cycles after the reset.
   * - tb_trn rx_reset, rx_reset_s18
     - Receive reset in each training step
     - 20 retrains started by side A, with a receive reset of B in the lane
       test, in CONFIG, as its TRN_ALIGNED is due, in ALIGN with A's SDS
       still caught, at A's SDS and from ALIGN until past A's SDS. Each must
       be back in ACTIVE within 20,000 cycles and stay there with no link
       down, the expected width and maps, and as many lane test results
       taken as TRN_LANES sent. The retrain counts must match the rounds,
       with one more where B misses A's SDS.
   * - tb_trn lane_abort
     - Lane test cut by x_EN
     - Two rounds. B is disabled up to 1,300 cycles into its lane test and
       enabled 20 to 2,000 cycles later, so its window ends while it is
       down. B must not take that result, and both sides must be ACTIVE
       within 150,000 cycles, after A's step timeout, with the expected
       width and maps and no link down.
   * - tb_trn lane_restart
     - Lane test restarted as the cut window ends
     - Eight rounds. B is disabled 200 to 300 cycles into its lane test and
       A restarts its training at once, so B holds A's TRN_DETECT and goes
       back to LANE_TEST as soon as it is enabled 100 cycles later. The time
       A's training sets reach B's lanes is moved so that B's new start falls
       in the cycle in which the done of the cut window is out (four rounds),
       or one cycle before or after it. Each side must take exactly one lane
       test result per round, none within 1,100 cycles (the stand-in's
       window) of its latest start, and come back to ACTIVE with the expected
       width and maps and no link down.
   * - tb_lane lane_cut, lane_cut_rx_phase
     - Lane test restarted while the cut window is in the crossings
     - mrt_ftx into mrt_rxln with a shuffled lane order, one dead lane and
       delays up to 40 bits, with the receive clock in phase with clk or
       shifted 1,100 ps. A lane test is cut 200 cycles after its start by
       taking both modes to 0 for 100 cycles, and the next one starts 0 to 31
       cycles before the done of the cut window would reach clk, measured on
       a clean test. At least one restart must come before the cut window
       ends in x_rx_clk (11 and 10 of the 32 do). Every new done must come at
       least 1,024 cycles after its start and report the live lanes good with
       no word in error and the dead lane failed.

Two checker assertions hold the same rule in every run that binds them.
a_done_own_window of mrt_rxln_chk requires every done passed to training to
close a full window of 1,024 words opened by the latest trn_rx_test_start, and
a_capture_own_window of mrt_trn_chk requires every result taken to come at
least 960 cycles after the latest start, which leaves room for a receive
clock up to 5% fast.

Nullified flits at the ports
----------------------------

A nullified flit carries the complement of its CRC in the CRC field, and every
port must drop it without a NAK, count it in its NULLIFIED register and take
its ACK, NAK and credit fields as from a NOP. The tb_fwd neighbors send such
flits on request. A neighbor nullifies a share of its payload flits set by
``+nbr_a_nullify`` or ``+nbr_b_nullify`` (in percent), and it sends the same
payload again later as a new flit with the same sequence number, because the
nullified flit used no sequence number, credit or replay slot. The reference
model never counts a nullified flit as sent, so one that gets through shows up
as a flit delivered early or twice. A neighbor sends NULL_OK per
``+nbr_a_null_ok`` or ``+nbr_b_null_ok`` (1 by default), nullifies nothing
toward a retimer that sent NULL_OK 0, and fails every nullified flit it
receives after it sent 0 itself. With ``+nbr_a_null_force`` (or ``_b_``) it
nullifies whatever the retimer sent, which tests the receive side of a port
on its own, since a port must accept nullified flits in any case.

Every run below keeps CT_CTRL at 0, so the retimer forwards in
store-and-forward mode and must send no nullified flit at all. The transmit
side of cut-through (review findings CT-1 to CT-3) has its own runs below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - Covers
     - Checks
   * - null_a, null_b
     - Receive of a nullified flit
     - Neighbor A (or B) nullifies 20 % of its payload flits under saturating
       traffic both ways. Every flit is delivered once and in order,
       x_NULLIFIED (0x180, 0x190) equals the number the neighbor sent,
       CRC_FAIL, NAK_SENT and DUPLICATES stay 0 and neither neighbor sees a
       NAK. null_b runs the receive clocks at +300 and -300 ppm.
   * - null_both_width8
     - Receive of a nullified flit
     - The same with both neighbors nullifying (10 % and 40 %), hop A at 8
       lanes and the largest skew.
   * - null_nak, null_nak_b
     - CT-4
     - Neighbor A (B in null_nak_b) drops one flit of the retimer and sends
       its NAK in a nullified NOP on an idle hop, then in a nullified
       payload flit under load. The retimer must replay within the bound of
       26 cycles from the NAK flit, count one NAK_RCVD and no TIMEOUTS at the
       port, and send no NAK to that neighbor.
   * - null_idle
     - IDLE_LIMIT
     - IDLE_LIMIT is set to 256 slots and neighbor A nullifies every payload
       flit for 4,096 cycles while it always has one to send, so nothing
       but nullified flits reach port A. Hop A must not retrain, and port A
       must see no replay timeout, because the ACKs toward A ride in those
       flits. A_NULLIFIED must equal the number sent.
   * - null_reserved
     - Reserved type
     - Neighbor A sends 20 nullified flits of type 3 among light traffic,
       each with the NAK bit set, an ACK 100 past the last one sent and a
       credit count 100 higher than the last one. Port A must count all 20
       in A_NULLIFIED and take none of their fields (no NAK_RCVD, no
       REPLAYS, nothing in the error log, no credit overrun at A).
   * - null_ok_status
     - Capability exchange
     - x_STATUS.NULL_OK (bit 6) reads 1 on both ports after link-up. It
       then follows neighbor B, which offers the other value at a retrain
       started by the retimer (CTRL.B_RETRAIN) and its first value again at
       a retrain it starts itself. Both neighbors must receive NULL_OK 1 from
       the retimer every time.
   * - null_ok_zero
     - Capability exchange
     - The same starting from NULL_OK 0 at neighbor B, while neighbor A
       nullifies 20 % of its payload flits. B must receive no nullified
       flit.

Cut-through registers
---------------------

CT_CTRL and the four cut-through counters are checked in tb_csr, in every run
of its list. The register model of the testbench follows them through the
random accesses from APB and both sidebands as well as through the directed
checks below, and it compares cfg_ct_ab_en and cfg_ct_ba_en with CT_CTRL in
every cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Expected
   * - Reset
     - CT_CTRL, A_CT_GOOD, A_CT_NULL, B_CT_GOOD and B_CT_NULL read 0 and both
       enables are low. A reset after CT_CTRL was set to 0x3 and every
       counter counted one event clears them again.
   * - CT_CTRL bits
     - Writing 0xFFFFFFFF reads back 0x3 without PSLVERR, and writing
       0xFFFFFFFC reads back 0. AB_EN drives cfg_ct_ab_en alone and BA_EN
       drives cfg_ct_ba_en alone. A write without the byte 0 strobe keeps
       both bits.
   * - Counting
     - Overlapping bursts of 3, 5, 6 and 2 events on evt_a_ct_good,
       evt_a_ct_null, evt_b_ct_good and evt_b_ct_null give exactly those
       counts, each in its own register, and leave A_NULLIFIED and
       B_NULLIFIED at 0.
   * - Clear on read
     - A read returns the count and leaves 0. A read in the cycle of an event
       returns the old value, and the counter then holds 1.
   * - Saturation
     - A counter preloaded to 0xFFFFFFFE stops at 0xFFFFFFFF. A saturated
       counter read in its event cycle returns 0xFFFFFFFF and then holds 1.
   * - Writes to counters
     - A write to any of the four counters over APB gets PSLVERR and keeps
       the count. A write to A_CT_GOOD over sideband B gets error = 1 in
       REG_CPL.
   * - Sidebands
     - CT_CTRL written over sideband A reads back over sideband B, and a
       write over sideband B reads back over APB. A sideband read of
       A_CT_NULL or B_CT_GOOD returns the count and clears it.

tb_csr drives the event inputs itself. That port B gets AB_EN, port A gets
BA_EN and a port's events reach its own counters is left to the tb_fwd runs of
cut-through mode.

Cut-through at the ports
------------------------

With CT_CTRL set, a transmit port may start a flit that is still arriving on
the other port and nullify it at its last beat. The tb_fwd port check accepts
a nullified flit from the retimer only toward a neighbor whose last
TRN_DETECT carried NULL_OK = 1, and only while the enable bit of that
direction is set or was cleared less than 64 cycles before the flit's first
beat, because a flit on the wire ends in the mode it started in. The
testbench recomputes its RS parity and the complement of the CRC of bytes 0
to 243 on its own. The flit must carry the next new sequence number of the
hop, and the next good new flit must carry the same one. Any other nullified
flit from the retimer fails the run, as it did before. The neighbor takes
the ACK, NAK and credit fields of a nullified flit and delivers nothing from
it, so the reference model checks that the good flits reach each neighbor
once and in order per stack, as in store-and-forward mode.

The ports do not show whether a good flit was cut through, so we tell by its
latency. A good first transmission counts as a cut-through flit when it
leaves under the cut-through goal of the specification (18 cycles at 16
lanes, 20 at 8 lanes), that is within 17 or 19 cycles of the first arrival
of the flit. The specification bounds a store-and-forward flit from above
only, so one may leave at the goal itself. Some clean flits of
fix_latency_width8 leave after 20 cycles with the mode off, and at 16 lanes
the store-and-forward part of ct_flow has clean flits at 18 cycles, as do
328 and 198 flits of ct_fix_latency at ports A and B, whose x_CT_GOOD (678
each) equals the flits within 17. A flit at exactly the goal is therefore
counted apart. Telling by latency holds only while the
store-and-forward path stays slower than 17 and 19 cycles, and every
cut-through run checks this on its own flits: a flit under the goal while
its direction is off, or toward a neighbor that sent NULL_OK = 0, fails the
run. A corrected flit under the goal fails as well, because a corrected
flit is never sent good as a cut-through flit. The same rule decides which
flits the model-case runs below take as cut through. x_CT_GOOD must lie
between the flits counted this way and, in ct_flow at low load, that count
plus the flits at the goal and those over it that met a skip set, or else
the number of first transmissions. x_CT_NULL must equal
the nullified flits seen on port x. A retrain can cut a flit on the wire,
so in ct_retrain each retrain of the hop adds one to the upper bound.
FLITS_TX counts a good cut-through flit, and a nullified one only when it
goes out again from its queue, so it must equal the first transmissions
seen on the port. The counters are read only when both neighbors are idle,
so every flit they count has reached the port.

Three cases loosen these bounds. From a 16-lane hop to an 8-lane one the
store-and-forward path can come within the 8-lane goal of 20 cycles
(in a trial of ct_degrade8 port B sent 1,132 flits within it while
B_CT_GOOD counted 436). The
same holds once a neighbor clock has run outside the specified offset,
because the elastic buffer may then be left at a lower fill, which takes
cycles off the store-and-forward path. In both cases no flit is counted as cut
through and x_CT_GOOD is bounded by the first transmissions alone. A link down
can cut a first transmission on the wire of its hop, which FLITS_TX counts but
the port never shows whole, so in ct_link_down FLITS_TX may exceed the first
transmissions by one per link down of the hop.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - Covers
     - Checks
   * - ct_flow, ct_flow_width8
     - Latency goal, counting
     - Light traffic (25 flits per 1,000 slots per stack, 9 NOP slots after
       each) first runs in store-and-forward mode, where no flit may leave
       under the goal and both counters stay 0. CT_CTRL reads 0 after reset and 3
       after it is written. Then CT_CTRL = 3 with the same
       traffic: every clean flit within 18 cycles (20 at 8 lanes) at each of
       the 4 slot phases, with at least 20 flits per phase and port, and a
       flit meeting a skip set within 28. Saturating traffic follows. Nothing
       is nullified on these clean hops, the neighbors see no failed flit, gap
       or NAK, x_NULLIFIED, CORRECTED, UNCORRECTABLE, CRC_FAIL and NAK_SENT
       stay 0. In the store-and-forward part every clean flit must leave
       within 24 cycles and one meeting a skip set within 28, at whatever
       phases it reaches. Both receive clocks run at +300 ppm, and
       ct_flow_width8 runs both hops at 8 lanes.
   * - ct_flow_skew_max, ct_flow_width8_skew_max
     - Latency goal at the largest skew
     - ct_flow with both hops at the largest skew and bit offsets, neighbor
       A at -300 ppm and B at +300 ppm, at 16 and at 8 lanes.
   * - ct_flow_eb4, ct_flow_eb4_width8, ct_flow_eb16, ct_flow_eb16_width8
     - Latency goal at EB_DEPTH 4 and 16
     - ct_flow at EB_DEPTH 4 and 16 (16 with RPLY_DEPTH 128, as
       latency_eb16), both hops at the largest skew, the receive clocks at
       -300 and +300 ppm (EB_DEPTH 4) or +300 and -300 ppm (EB_DEPTH 16),
       at 16 and at 8 lanes. The goal is checked at each of the 4 slot
       phases with at least 20 flits per phase and port, as in ct_flow.
   * - ct_fix_latency, ct_fix_latency_width8
     - Corrected flits with cut-through on
     - The bursts of fix_latency and fix_latency_width8 (200 and 60) with
       CT_CTRL = 3. A corrected flit that leads a burst is started as a
       cut-through copy and nullified, and then goes out from its queue.
       Corrected flits and the flits behind them must leave within 36
       cycles, other clean flits within 24 and flits meeting a skip set
       within 28, and the corrected and clean flits must reach all 4 slot
       phases. Each port
       must send a nullified copy of a corrected flit and a flit counted as
       cut through, no NAK or replay may occur, and x_CT_GOOD and x_CT_NULL
       are checked as above.
   * - ct_phase_mixed_a8_skew0, ct_phase_mixed_a8_skew_max,
       ct_phase_mixed_b8_skew0, ct_phase_mixed_b8_skew_max
     - Clean latency with the hops at different widths
     - The light traffic of ct_flow (600 flits) with CT_CTRL = 3 from
       link-up, hop A (a8) or hop B (b8) at 8 lanes and the other at 16, at
       zero and at the largest skew, both receive clocks at +300 ppm. Each
       run carries flits from 8 lanes to 16 on one port and from 16 to 8 on
       the other. The specification gives the cut-through goal only for
       hops of one width, so here every clean flit must leave within 24
       cycles at each of the 4 slot phases, with at least 20 flits per phase
       and port, and a flit meeting a skip set within 28, with at least one
       such flit per port. Both x_CT_GOOD must count some flits, nothing may
       be nullified, and CORRECTED, UNCORRECTABLE, CRC_FAIL and NAK_SENT
       stay 0.
   * - ct_fix_single_mixed_a8_skew0, ct_fix_single_mixed_a8_skew_max,
       ct_fix_single_mixed_b8_skew0, ct_fix_single_mixed_b8_skew_max
     - Corrected flits alone with the hops at different widths
     - CT_CTRL = 3 and the widths and skews of the ct_phase_mixed runs, the
       receive clocks at +300 and -300 ppm. In 64 rounds both neighbors send
       one payload flit with symbol errors in bytes 10 to 243, a few cycles
       apart, and wait until it has been delivered and at least 36 cycles
       more. The flit carries one symbol error, one in each codeword or two
       in each, in turn, and in every fourth round 1 to 3 clean flits follow
       right behind it, paced on the 16-lane hop as in fix_latency_mixed_a8_skew0.
       The nullified copy is not the flit's departure, so
       each corrected flit is timed to its good transmission. Corrected
       flits and the flits behind them must leave within 36 cycles, every
       one of the 128 corrected flits must be measured, with at least 3 at
       each slot phase of each port, and each port must send a nullified
       copy of a corrected flit. No NAK or replay may occur.
   * - ct_fix_latency_mixed_a8_skew0, ct_fix_latency_mixed_a8_skew_max,
       ct_fix_latency_mixed_b8_skew0, ct_fix_latency_mixed_b8_skew_max
     - Corrected flits in bursts with the hops at different widths
     - ct_fix_latency with 40 bursts and the widths and skews of the
       ct_phase_mixed runs, the neighbor on the 16-lane hop paced as in
       fix_latency_mixed_a8_skew0. The receive clocks are at +90 and +77
       ppm (a8, zero skew), +77 and +90 ppm (b8, zero skew), +300 and -300
       ppm (a8, largest skew) and -300 and +300 ppm (b8, largest skew).
       The limits and checks are those of ct_fix_latency, except that
       x_CT_GOOD must count some flits in place of a flit counted as cut
       through.
   * - ct_errors, ct_errors_width8
     - CT-1, CT-3
     - CT_CTRL = 3 and 60 flits per 1,000 slots per stack both ways. Every
       300 to 1,500 cycles one neighbor sends a burst of 1 to 4 flits with a
       CRC error (one bit of the CRC field flipped before the RS parity) or 1
       to 3 flits with 1 or 2 symbol errors per codeword behind the tag. Each
       port must send at least one nullified copy of a flit that arrived with
       a CRC error and one of a corrected flit. In ct_errors the neighbors
       also nullify 3 % of their payload flits, and each port must send a
       nullified copy carrying the tag of such a flit. x_NULLIFIED must
       equal the nullified flits that reached port x intact or corrected,
       since a burst can hit a nullified flit too. Every flit is
       delivered once and in order after the upstream replay, the neighbors
       see no failed flit, gap or NAK, and x_CT_NULL equals the nullified
       flits seen. ct_errors_width8 runs both hops at 8 lanes, hop A at the
       largest skew.
   * - ct_null_ok_off
     - NULL_OK = 0
     - Neighbor B sends NULL_OK = 0, with CT_CTRL = 3 and bursts of CRC
       errors or symbol errors from both neighbors. Port B must send no
       nullified flit and no flit under the goal, B_CT_GOOD and B_CT_NULL
       read 0 and neighbor B sends no NAK, while flits to A are cut
       through. B then offers NULL_OK = 1 at a retrain it starts
       itself, B_STATUS.NULL_OK reads 1, and flits to B must be cut through.
   * - ct_toggle
     - Mode changes
     - CT_CTRL takes a new random value every 100 to 1,500 cycles under
       traffic both ways, with a CRC error burst after about one write in
       three, at least 10 writes and each direction turned on at least 3
       times. Delivery and the port check as above, x_CT_NULL equal to the
       nullified flits seen. Receive clocks at -300 and +300 ppm.
   * - ct_nak
     - NAK during a cut-through flit
     - In 128 rounds neighbors A and B in turn drop one flit of the retimer
       and NAK it, with CT_CTRL = 3 and 80 flits per 1,000 slots per stack
       both ways. Once the flit is dropped, the other neighbor stops its own
       traffic and sends one flit, so that its copy can be on the wire when
       the NAK comes. The flit is queued a lead before the NAK is due to
       leave, plus an offset swept over the rounds from 0 to one slot of
       its own hop plus 5 cycles (9 cycles from a 16-lane hop, 13 from an
       8-lane one). The lead depends on the widths of both hops, as in the
       table below. Each dropped flit must be replayed within the bound of
       26 cycles from the NAK flit and no replay timer may expire. At each
       port at least one NAK must meet a cut-through flit on the wire,
       which shows as a nullified flit. The receive clocks run at +300 and
       -300 ppm, and both neighbors send 0 to 3 skip sets at random after
       each payload flit, so that the slot phase of one neighbor moves
       against the other's. Without the skip sets the retimer lines up its
       transmit toward a 16-lane hop with the arrivals from an 8-lane one,
       and the NAK then kept one phase against the timed flit that missed
       the copy in every round.

       ============ ============ ===================
       NAKing hop   Timed flit   Lead (cycles)
       ============ ============ ===================
       16 lanes     16 lanes     4
       16 lanes     8 lanes      10
       8 lanes      16 lanes     -1 (after the NAK)
       8 lanes      8 lanes      4
       ============ ============ ===================
   * - ct_retrain
     - Retrain during cut-through
     - Each hop is retrained twice by CTRL.x_RETRAIN and twice by its
       neighbor, with CT_CTRL = 3 and traffic both ways. Both hops keep
       their state, every flit is delivered once and in order, flits to both
       ports are cut through, and x_CT_NULL lies between the nullified flits
       seen and that number plus the retrains of the hop.
   * - ct_credit
     - CT-2
     - Neighbor B grants 1 or 2 entries per stack and frees them 2 to 30
       slots after the commit, with a round trip of 4 flit times on hop B,
       while A sends 60 flits per 1,000 slots per stack and now and then a
       CRC error. Flits to B often take the last
       credit of their stack while cut through and must still be delivered
       exactly once, with flits to B cut through.
   * - ct_eb_over_a, ct_eb_under_b
     - Elastic buffer error in mid-flit
     - CT_CTRL = 3 and 80 flits per 1,000 slots per stack both ways. The
       counters are first read with the bounds of ct_errors. Then, as in
       frame_eb, the clock of neighbor A runs at +30,000 ppm (neighbor B at
       -3,000 ppm in ct_eb_under_b) for 40,000 cycles, so the elastic buffer
       of that port overflows (underflows) again and again and drops or
       delays beats of the flit in flight. That port must count at least one
       buffer error and the other none, NAK_SENT and PROTO_ERR must not
       exceed EB_ERR, and the neighbor must receive every NAK counted and
       never replay on its timer. Only a buffer error can break a flit that
       reached the pins intact, and the far port must send at least one
       nullified copy of such a flit. Under traffic a restart seldom meets
       a copy, because it breaks one only in a cycle or two after the copy
       has started, so the clock then stays off for another 20,000 cycles
       in which that neighbor sends only flits aimed at the restarts. irq,
       with only the buffer error bit of the port enabled, shows each
       restart, and the restarts come at a steady interval (194 cycles at
       +30,000 ppm, 32 more for each skip set the buffer deletes). After
       each restart the neighbor queues one payload flit so that its beat 0
       reaches the pins 8 to 23 cycles, swept over the restarts, before the
       next one is due, and the far port, idle otherwise, cuts it through.
       The neighbor's flits start only every 4 words while the restarts
       keep in step with its words, so it also sends 0 to 3 skip sets after
       each restart, in turn for each sweep of the lead. The log gives the
       nullified copies by the lead each flit met. In ct_eb_over_a 6 of 97
       aimed copies were nullified, all with beat 0 at the pins 17 or 18
       cycles before the irq of the restart, and none of the restarts under
       traffic met a copy. In ct_eb_under_b the restarts come about 950
       cycles apart, few flits are aimed, and the 4 copies nullified came
       under traffic. Delivery, the neighbors and
       x_NULLIFIED are checked as in ct_errors, and the counters with the
       loose bounds, with both x_CT_GOOD above 0.
   * - ct_rx_reset
     - Receive reset in mid-flit
     - CT_CTRL = 3 and 40 flits per 1,000 slots per stack both ways. In 40
       rounds a_rx_rst_n and b_rx_rst_n in turn are held low for 20 cycles,
       4 to 13 cycles after beat 0 of a new payload flit was complete at the
       pins, two passes per port. Both ports drain before each round, so the
       far port is idle and starts the copy. Each reset retrains its hop
       with its state kept and counts one in RETRAINS, nothing may be lost
       or dropped, and the far neighbor must see no failing flit. The far
       port must nullify at least one copy of a flit the reset cut, for each
       port. x_CT_NULL may exceed the nullified flits seen by one per reset
       of hop x, for a flit cut on its own wire.
   * - ct_link_down
     - Link down in mid-flit
     - The same faults as ct_rx_reset, with RETRAIN_CFG.RETRAIN_LIMIT = 0
       and CTRL.x_RETRAIN in place of the reset, so the hop goes down. Hop A
       goes down 16 times and then hop B 16 times. The reference model takes
       the flits toward the hop as lossy when irq rises with only that
       hop's link-down bit enabled. After each hop's rounds every other flit
       must arrive, in order and once, and the flits toward the hop that
       were lost must not exceed its DROPPED. Each port must nullify at
       least one copy of a flit the link down cut.
   * - ct_degrade8
     - Degrade to 8 lanes
     - CT_CTRL = 3 and 60 flits per 1,000 slots per stack both ways. After a
       part at 16 lanes, checked as in ct_errors, three receive lanes of hop
       B lose detect at once and the hop retrains to 8 lanes under traffic.
       Hop A must keep running with no gap over 32 cycles, and RETRAINS,
       IRQ_STATUS, RX_LANES and STATUS are checked as in degrade8. Traffic
       then goes on with hop B at 8 lanes, B_CT_GOOD must count some flits,
       and the bounds for hops of different widths apply.
   * - ct_mixed_b8, ct_mixed_a8
     - Hops of different widths
     - Hop B (A) at 8 lanes from link-up and the other hop at 16, CT_CTRL =
       3, light traffic as in ct_flow and then saturating traffic on clean
       hops. Nothing may be nullified, both x_CT_GOOD must count some flits
       at low load, and CORRECTED, UNCORRECTABLE, CRC_FAIL and NAK_SENT stay
       0. The log gives the latency of first transmissions per port at low
       load, and ct_degrade8 gives it before and after the degrade.
   * - ct_stall
     - Stalled stack
     - CT_CTRL = 3 and 60 flits per 1,000 slots per stack both ways, and
       neighbor B grants no more credit on stack 1. While flits of stack 1
       wait in the retimer toward B, stack 1 must deliver no more than B's
       credits allow, every other stack must keep delivering, and at least
       one flit of stacks 0, 2 and 3 from A must leave port B under the
       cut-through goal. B then frees stack 1 and everything is delivered,
       with the checks of ct_errors.
   * - ct_ber, ct_ber_long
     - Bit errors
     - The errors run with CT_CTRL = 3, random bit errors at 1e-6 and
       bursts on both directions of hop A, 6,000 flits (100,000 in
       ct_ber_long, make test-long). ct_errors places its errors on chosen
       flits and has no random bit errors. Saturating traffic leaves little
       to cut through, so it alternates with 60 flits per 1,000 slots per
       stack in ten phases. The correction counters are checked as in
       errors, flits must be cut through both ways, neighbor B must see
       nothing wrong, and x_CT_NULL must equal the nullified flits seen.
   * - ct_throughput_plus_long, ct_throughput_minus_long
     - Throughput
     - throughput_plus_long and throughput_minus_long with CT_CTRL = 3, in
       make test-long. Under saturating traffic with both receive clocks at
       +200 ppm (-200 ppm) the payload share of the transmit slots must be
       at least 97 % at each port over 50,000 measured slots. Nothing may be
       nullified on these clean hops, and the counters and neighbors are
       checked as in ct_flow under load. No flit is cut through in these
       runs (known issues).

Cases from the protocol models
------------------------------

The protocol models found nine cases for nullified flits and cut-through,
each by failing a copy of a model with one rule taken out (``doc/models.rst``,
in the same order below). Cases 1 to 3 are receive rules, and the others need
the transmit start of cut-through. Where a case hangs on a timing that the
ports cannot set, the run sweeps an offset over its rounds and fails if the
case is never reached. The ranges of ct_nak_copy and ct_lp_copy, and the
timed flit of ct_nak, were set on a trial merge of the transmit start with
CT_CTRL and its counters, where each run reached its case in 2 to 6 rounds.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Model case
     - Run
     - Checks
   * - 1. NAK in a nullified flit
     - tb_fwd null_nak, null_nak_b, ct_nak_in_null
     - null_nak and null_nak_b send the neighbor's NAK to port A or B in a
       nullified flit (table above). In ct_nak_in_null the retimer is the
       sender. CT_CTRL = 3, and over 64 rounds each neighbor in turn sends
       a flit with a CRC error to its own port, and the other neighbor a
       flit with a CRC error 0 to 31 cycles later, whose copy that port must
       nullify. Each bad flit must get exactly one NAK and be replayed
       without the neighbor's replay timer. At each port at least one NAK
       must arrive in a nullified flit.
   * - 2. Nullified flit toward a neighbor without NULL_OK
     - tb_fwd null_then_crc, ct_null_ok_off
     - In null_then_crc a neighbor nullifies a payload flit and sends it
       again at once with a CRC error, on an idle hop, 8 rounds over both
       ports. The port must count 1 in x_NULLIFIED, 1 in CRC_FAIL and 1 in
       NAK_SENT, and the neighbor gets one NAK and replays without its
       timer. A port that took the nullified flit for a CRC error would
       count 2 CRC_FAIL, and its NAK state would swallow the NAK for the
       real error. ct_null_ok_off covers the transmit rule (table above).
   * - 3. Nullified flit and the expected sequence number
     - tb_lrx null_seq, tb_fwd null_seq
     - tb_lrx null_seq sends payload flits 0 and 1, a nullified payload
       flit with seq 2, a NOP with seq 2 and payload flit 2, then the same
       at seq 3 with the nullified flit corrected first. Its reference
       expects 4 commits, 2 nullified flits and no NAK, NOP behind E or
       duplicate. tb_fwd null_seq does the same at the ports, 8 rounds
       over both ports: payload flit n, a nullified copy with seq n + 1, one
       NOP and payload flit n + 1. x_NULLIFIED must read 1 per round, and
       CRC_FAIL, NAK_SENT, PROTO_ERR, DUPLICATES and ERRLOG_CODE 0, with no
       NAK or replay timeout at the neighbor.
   * - 4. Nullified flit cut through (CT-1)
     - tb_fwd ct_null_upstream, ct_errors
     - In ct_null_upstream, CT_CTRL = 3 and idle hops, neighbors A and B in
       turn nullify one payload flit and send it again, 16 rounds. The far
       neighbor must receive exactly one nullified copy carrying the flit's
       tag, x_NULLIFIED of the near port and x_CT_NULL of the far port
       read 1, x_CT_GOOD at most 1, and the flit sent again is delivered
       once. ct_errors meets the case at random and needs at least one such
       copy per port.
   * - 5. NAK while a cut-through flit is on the wire
     - tb_fwd ct_nak_copy
     - AB_EN set, 60 rounds. Port B streams one copy at a time, so n + 1
       must arrive after n has left port B. In even rounds A sends a flit
       with n right behind it, so n leaves from its queue, and in odd rounds
       n alone, so it is cut through. A sends n + 1 after 5, 6 or 7 NOP
       slots, and B drops the first arrival of n and NAKs it with no ACK
       delay. When the copy of n + 1 went out nullified, n + 1 must follow
       good with the seq of n plus 1. A good n + 1 that starts 16 cycles or
       more after the NAK flit began to arrive and before the replay of n
       fails the run. At least one round must nullify n + 1 with n sent from
       its queue (at the cut-through goal or over it). TIMEOUTS of port B stays 0 and
       B_CT_NULL equals the nullified flits seen. The receive clocks run at
       +300 and -300 ppm, so that the phase of the NAK against the copy
       drifts over the rounds.
   * - 6. Duplicate cut through at the low-power check
     - tb_fwd ct_lp_copy
     - The retimer may start a duplicate but never does, so the run uses
       the other flit that leaves nothing held behind its copy, a nullified
       one. AB_EN set, 21 rounds. B asks for low power and then A, both
       confirm, and A then sends one nullified payload flit 40 down to 0
       cycles, in steps of 2, before the last LP_CONFIRM has crossed the
       sideband. Both neighbors must receive the same answer, a round that
       ends in LP_CANCEL must have a nullified copy of the flit on port B,
       and no port may go to electrical idle in the middle of a payload
       flit. At least one round must end in LP_CANCEL with the copy, which
       the retimer sends only if it counts the copy as a flit held. The flit
       sent again afterwards is delivered once.
   * - 7. New flit chosen during a cut-through flit
     - tb_fwd ct_hold
     - AB_EN set, stack 1 of neighbor B stalled with one entry, 64 rounds. A
       stack 1 flit (f2) waits at port B for credit, B's grant is released
       0 to 31 cycles before A sends a stack 0 flit (f1). Whenever f1 leaves
       first, f2 must follow with the seq of f1 plus 1, and nothing may be
       nullified. At least 3 rounds must have f1 cut through and f2 within
       12 cycles of its first beat.
   * - 8. NAK during a cut-through flit at the unit
     - tb_fwd ct_nak_copy
     - The rounds of case 5 in which n itself was cut through good (the odd
       rounds). At least one must nullify n + 1. tb_txs has no run for this, because
       the unit ports of the cut-through beat source are not defined yet.
   * - 9. Cut-through start with the ring full
     - tb_fwd ct_ring_full (RPLY_DEPTH 32)
     - AB_EN set, 3 rounds. Neighbor B holds its ACK, and port B sends 32
       flits and stops. A then sends one clean flit, which must not leave
       port B for 1,000 cycles, and once B's ACK moves again it must not
       leave under the cut-through goal. B_CT_GOOD and B_CT_NULL read 0 from the
       full ring to the end of the round, and neighbor B commits no flit
       past the ring.

Proved properties
-----------------

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` as its
own sby job, ``FORMAL_JOBS`` at a time, each under a wall-clock limit of
``FORMAL_LIMIT`` seconds (900 by default). A task passes only when sby writes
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
     - mrt_lrx_chk a_nak_once, which also lets a too-early closing beat
       start a new NAK state in the cycle a decision clears the old one (the
       proof drives no such beat)
   * - mrt_lrx seq8, seq3, ack8, ack3
     - A nullified flit, clean or corrected, is decided but never kept,
       raises no NAK, leaves the NAK state and E alone, and is neither an
       error nor a duplicate.
     - mrt_lrx_chk a_null_not_kept, a_null_no_nak, a_null_expected_holds,
       a_null_no_error
   * - mrt_lrx seq8, seq3, ack8, ack3
     - The ACK and NAK fields of a nullified payload flit or NOP go to the
       replay ring as from a NOP, and a nullified flit of a reserved type
       gives no ACK, NAK or credit.
     - mrt_lrx_chk a_null_fields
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
   * - mrt_rxeb d4_full, d4_half, d8_full, d8_half (bounded)
     - Under drift within the specification, no overflow or underflow flag,
       every beat read in write order and inside the safe window, a skip
       set deleted only at or above the high mark and inserted only below
       the low one, with the flit beats around it untouched.
     - mrt_rxeb_chk a_read_age_min, a_read_age_max, a_no_read_outside_marks,
       a_flit_beats_in_order, a_delete_above_high, a_insert_below_low,
       a_skip_index_zero, a_insert_repeats_skip
   * - mrt_rxeb d4_full_pause, d4_half_pause (bounded)
     - With the read side stopped and the writer paused and restarted, no
       beat from before the pause is read after it, and the fill of a
       stopped read side is below the band once the write pointer has stood
       still.
     - mrt_rxeb_chk a_read_age_max, a_rd_stopped_below_band_in_pause
   * - mrt_sfb bmc, ct (bounded)
     - Per stack, occupied plus outstanding entries stay within 4 +
       POOL_CAP, the pool used stays within the pool and the sum within
       SFB_DEPTH. Outstanding and cumulative counts match the grants and
       commits, credit_ok is outstanding > 0, and at most one stack is
       granted per cycle.
     - mrt_sfb_chk a_owned_within_cap, a_owned_within_depth,
       a_pool_within_size, a_outstanding_matches, a_count_matches_grants,
       a_credit_ok, a_one_grant
   * - mrt_sfb bmc, ct (bounded)
     - Every kept commit gets an entry taken from the free list, every
       entry is free, queued on exactly one stack, handed out, or held out
       of its queue by a stream, and the free count and the occupied count
       of each stack agree with them.
     - mrt_sfb_chk a_keep_allocates, a_alloc_is_free,
       a_alloc_from_free_list, a_free_list_count, a_entries_conserved,
       a_occupied_matches, a_free_once
   * - mrt_sfb bmc, ct (bounded)
     - Each stack queue gives its entries back in commit order, with a
       rejoining flit at the head.
     - mrt_sfb_chk a_queue_order, a_queue_count
   * - mrt_sfb bmc, ct (bounded)
     - The flush drain drops only the flits queued at the flush (with a
       held flit that rejoins in the flush cycle), and all of them before
       the drain ends.
     - mrt_sfb_chk a_drain_only_doomed, a_drain_complete
   * - mrt_sfb bmc, ct (bounded)
     - An entry being read is not allocated again from the request of its
       pair 0 to the read of its pair 1.
     - mrt_sfb_chk a_no_alloc_during_read
   * - mrt_sfb ct (bounded)
     - Only the kept flit of a live stream is held out of its queue, and
       only when it can go out good: kept with no correction, under the
       stack of the header mrt_txs took, and with no skip beat inside it.
       From its commit until its copy settles it is never handed out from
       the queue. A good copy hands it out as a pop would, so the entry and
       credit checks above hold with it, and a copy given up, or a flush,
       puts it at the head of its queue in the same cycle (CT-2).
     - mrt_sfb_chk a_ct_hold_is_stream, a_ct_hold_clean, a_ct_held_not_queued,
       a_ct_held_not_popped, a_ct_clean_held, a_ct_good_held,
       a_ct_front_held, a_ct_front_settled, a_ct_front_no_pop,
       a_ct_rejoin_head
   * - mrt_sfb ct_order (bounded)
     - No flit of its stack committed before a rejoining flit is still
       queued when it rejoins.
     - mrt_sfb_chk a_ct_rejoin_in_order
   * - mrt_sfb ct (bounded)
     - Every stream beat is the receive beat of the cycle before, with its
       landed index and no read beat beside it, for any content of the
       landing rows and patch records, so no record is applied to a slot
       that is not decided (CT-3).
     - mrt_sfb_chk a_ct_stream_raw
   * - mrt_sfb ct (bounded)
     - While a read is in flight, its entry takes no RAM write during a RAM
       read, and its landing slot takes no beat or patch record and is not
       released during a landing read.
     - mrt_sfb_chk a_no_copy_during_read, a_no_land_write_during_read,
       a_release_rule
   * - mrt_txs_m046 ns4, ns1
     - Mutant row M046 gives every cut-through copy the same verdict at its
       last beat and the same CRC as the unit.
     - none, because the harness only ties the row's register to the unit
   * - mrt_lrx_m037 ns4, ns1
     - Mutant row M037 gives every hold the same stack as the unit.
     - none, because the harness only compares the row's stack select with
       the unit's

The mrt_lrx harness feeds back-to-back flits with a free header and CRC
field, free clean and fixable verdicts and free correction results within the
rules of mrt_fdec (result 8 cycles after a fixable verdict, at most four
distinct positions, zero count for an uncorrectable flit). The CRC of the
flit and the correction check mrt_lrx_fix are cut, so their CRC results are
free, and the harness gives mrt_lrx_fix its port timing (the patched header
and an RS pass for a non-zero count, one cycle after fdec_fix_valid). Because
the CRC results are free, any flit may come out nullified, clean or
corrected. The harness keeps the results it saw for each flit and works out
on its own which decision is a nullified one, so the unit's queue must carry
them correctly. Its sfb stub writes kept flits in order, in tasks ack8 and
ack3 no later than the sfb copy engine does: 5 cycles after the decision or 4
cycles after the previous write, whichever is later. The 17-cycle bound is the 11-cycle decision of a
corrected flit plus that copy time and one cycle to the ACK, and it holds for
every flit behind a correction because closing beats are at least four
cycles apart. The copy time itself is not proved. It is checked end to end by
a_ack_bound_after_fix in every run with the real mrt_sfb.

The mrt_lrx covers run at 3-bit sequence numbers in three tasks, because one
task with all of them and corrections live did not get past step 21 in half
an hour. cover_seq marks no flit fixable and reaches a NAK after two writes,
a commit at E = 7, and a duplicate and a gap across the wrap of E. cover_fix
has corrections live and reaches a commit at E = 2 with two writes pending, a
corrected flit committed with three flits waiting behind it, and a clean flit
committed from behind a correction with two writes pending. Two writes
pending need commits in consecutive cycles, and only the flits released by a
correction give that, so these covers are in cover_fix. cover_seq also
reaches a nullified flit with its NAK bit set that arrives in NAK state with
the sequence number E, and cover_fix a nullified flit of a known type after
correction. cover_ack reaches a kept flit still unacknowledged 16 cycles
after its closing beat, the last cycle within the 17-cycle bound, at step 22. It skips the checks of steps 0
to 17 (sby option ``skip``), because the first closing beat comes at step 5
and no flit can be that old earlier. It is the longest task of ``make
formal``, at about 380 s of process time.

The mrt_sfb harness keeps a shadow of every entry (free, queued on a stack
at a position, handed out to mrt_txs and mrt_rply, or held out of its queue
by a stream, with its commit serial) and of each stack queue, and asserts
that the free ring window, the linked lists, owners, heads and tails of the
unit match it. Every task runs at SFB_DEPTH 10 and NUM_STACKS 2 (a shared
pool of 2) and gives a bounded result only. The script cuts the RAM, the
landing rows and the landing read word to free values, because they hold
data only, so the stream check holds for any content they have. Every
input is free within the rules below, each written in the harness as an
assumption that names the unit whose promise it stands for.

========= ===================================================================
Unit      Rule at the mrt_sfb boundary
========= ===================================================================
mrt_lrx   A keep needs a credit of its stack. With beats, every decision has
          a landed flit, and a decision without a correction keeps the
          stack of the received header.
mrt_port  With beats, flit beats come in index order 0 to 3. Skip beats may
          come anywhere.
mrt_txs   A take pops a non-empty queue outside a flush drain and reads the
          head it pops, and every read waits for sfb_rd_ready. No take
          comes while a stream is taken or in the cycle it ends.
mrt_txs   Beat 0 of a stream is taken only while idle and not reading, and
          an offer not taken drops txs_ct_want in the next cycle.
mrt_txs   While a taken stream waits to start, txs_ct_want stays up only if
          in the cycle before the queue of its header's stack was empty and
          the flit was first or decided clean, except in the cycle its first
          beat goes out.
mrt_txs   txs_ct_good comes with the fall of txs_ct_want, after a copy went
          on the wire, for a flit decided kept clean. Both are low in the
          cycle after txs_enable is low.
mrt_trn   A link down (sfb_flush) comes with txs_enable low.
mrt_rply  A replay reads, and a free names, an entry that is handed out.
          An entry is freed two cycles after a replay read of it at the
          earliest.
========= ===================================================================

Tasks bmc and cover land no beats, so a kept flit can be committed in every
cycle and the landing ring is left unchecked. bmc checks the entry, credit,
order, drain and read allocation rows of the table to depth 14. cover
reaches a full buffer (step 13), stack 0 at its reserve and a cap of 1 with
the pool exhausted while stack 1 holds credit (step 12), a flush drain with
both queues holding flits (step 5), and a free in the last cycle of a replay
read of the entry (step 7). Tasks ct and ct_cover land beats, so a decision
waits for the four beats of its flit, and streams run. ct checks every row
of the table except ct_order to depth 20, about five flits, within which the
ring of 8 landing slots never wraps. That is why the landing read check
also covers the release of the slot. ct_cover reaches a good copy (step 9),
a nullified copy back at the head (step 8) and ahead of a later flit of its
stack (step 12), a stream flit that a correction moved to a stack with a
flit queued, kept and not held (step 10), a rejoin in a flush cycle (step
8), the rejoined flit taken again (step 9), a landing read beside its own
RAM copy (step 8) and a release held back by a landing read (step 8).
ct_order checks the rejoin order alone to depth 14. It failed at step 11
while mrt_sfb held every kept flit of a stream, corrected or not (known
issues). A k-induction over the shadow invariants did not decide within 40
minutes at SFB_DEPTH 10 or 16.

We checked that ct fails on copies of the RTL with one planted fault each: a
held flit also queued, a good copy that also rejoins, a rejoin at the tail,
a stream beat passed through the patch select, a release not held back by a
landing read, a lookup that misses a waiting copy, and a hold in a flush
cycle. The last one was caught only after the drain rows were added. ct
also fails on the RTL from before the fix of the rejoin order, which held
corrected flits, and on a copy that holds the flit of a broken stream.

The mrt_txs_m046 harness leaves every input of mrt_txs free after a reset in
the first cycle, at NUM_STACKS 4 with SFB_DEPTH 64 (ns4) and at NUM_STACKS 1
with SFB_DEPTH 16 (ns1). Row M046 sets txs_ct_sent_q to all ones instead of
zeros when a stream enters. The harness keeps that register and a copy of
the unit's own, checks the copy against txs_ct_sent_q, and checks that the
two reads of the register give the same result with either. These are the
pass verdict, which counts only at a copy's last beat, and the beats that
go into its CRC, which read the register only for a beat already loaded.
The row changes nothing else, so the unit and the row stay in step for
every input, which makes the row equivalent. abc pdr proves both tasks in
about 6 s of process time each.

The mrt_lrx_m037 harness leaves every input of mrt_lrx free after a reset in
the first cycle, at NUM_STACKS 4 with 8-bit sequence numbers (ns4) and at
NUM_STACKS 1 with 3-bit ones (ns1). The CRC and correction checks are cut as
in the mrt_lrx proof, so their results are free as well. Row M037 drops the
s1 branch of the stack select of the hold, so a flit held at s1 takes the
stack of lrx_hdr_held. The harness builds the unit's select and the row's
from the same terms and checks both against lrx_hold_stack_next, the first
so that a change to the unit's rule fails the proof. The select feeds only
lrx_hold_stack, so the row and the unit stay in step for every input. abc
pdr proves both tasks in about 2 s. By hand, outside make formal, a cover
run reached the s1 branch with no older hold at step 5, and the proof failed
with the row changed to take the stack of lrx_hdr_s2 there.

Latency targets by width and mode
---------------------------------

The specification holds every latency and replay target at 16 lanes, at 8
lanes and with the hops at different widths, and in both modes. The table
below names the tb_fwd runs that measure each target in each case. A run
with one hop at 8 lanes (``_a8`` or ``_b8``) carries flits from 8 lanes to
16 on one port and from 16 to 8 on the other, so it covers both directions.
With cut-through on, the same-width runs check the goal of 18 or 20 cycles,
which is below the limit of 24.

.. list-table::
   :header-rows: 1
   :widths: 16 8 26 24 26

   * - Target
     - Mode
     - 16 lanes
     - 8 lanes
     - Different widths
   * - Clean flit, 24
     - SF
     - latency_skew0, latency_skew_max, latency_eb4, latency_eb16,
       land_phase_skew0, land_phase_skew_max
     - land_phase_width8_skew0, land_phase_width8_skew_max,
       latency_eb4_width8, latency_eb16_width8
     - land_phase_mixed and land_offsets_mixed, four runs each
   * - Clean flit, 24
     - CT
     - ct_flow, ct_flow_skew_max, ct_flow_eb4, ct_flow_eb16
     - ct_flow_width8, ct_flow_width8_skew_max, ct_flow_eb4_width8,
       ct_flow_eb16_width8
     - ct_phase_mixed, four runs
   * - Skip set met, 28
     - SF
     - measured in the clean runs, no count required
     - measured in the clean runs, no count required
     - skip_met_mixed_a8_skew_max, skip_met_mixed_b8_skew0, and measured in
       land_phase_mixed and land_offsets_mixed
   * - Skip set met, 28
     - CT
     - measured in the ct_flow runs, no count required
     - measured in the ct_flow runs, no count required
     - ct_skip_met_mixed_a8_skew0, ct_skip_met_mixed_b8_skew_max, and
       ct_phase_mixed with one flit per port
   * - Corrected flit and flits behind it, 36
     - SF
     - fix_latency
     - fix_latency_width8
     - fix_latency_mixed, four runs
   * - Corrected flit and flits behind it, 36
     - CT
     - ct_fix_latency
     - ct_fix_latency_width8
     - ct_fix_single_mixed and ct_fix_latency_mixed, four runs each
   * - Replay after a NAK, 26 and 32
     - SF
     - replay_phase, errors (errors_long in make test-long)
     - replay_phase_width8
     - replay_mixed_a8, replay_mixed_b8, and a few NAKs at the 8-lane port
       in errors_width8 and degrade8
   * - Replay after a NAK, 26 and 32
     - CT
     - ct_nak, ct_ber (ct_ber_long in make test-long)
     - ct_nak_width8
     - ct_nak_mixed_a8, ct_nak_mixed_b8

The NAK flit arrives on the port that replays, so a replay involves only
the hop of that port. With the hops at different widths we therefore hold
a replay on the 16-lane port to 26 cycles and one on the 8-lane port to 32,
the bounds the specification gives for those widths. replay_phase can't run
with the hops at different widths. The port fed by the 8-lane hop sends
hold skip sets between most flits, so the testbench finds no skip set of
the interval there to aim a drop at, and replay_mixed takes only the random
rounds of replay_phase.

The skip_met runs have their own port decoders, which tell a skip set on
receive from one on transmit. A flit meets a skip set on receive when the
port decoder saw a skip set of the neighbor within about one flit slot
before its first beat, as in the other latency runs, and on transmit when the retimer sends a skip set of the interval (by the
testbench's count of flit beats, as in replay_phase) after the flit's
arrival and before its first beat. SKIP_INTERVAL is 256 in these runs.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Run
     - Checks
     - Limit
   * - skip_met_mixed_a8_skew_max, skip_met_mixed_b8_skew0
     - Hop A (a8) or hop B (b8) at 8 lanes and the other at 16, at the
       largest skew (a8) or with none (b8), both receive clocks at +300
       ppm. In 96 rounds each neighbor sends one payload flit and waits until
       both flits are delivered. The rounds take turns: the flit comes right
       behind one or two skip sets of its neighbor, it is timed to land
       shortly before the next skip set of the interval on the far port
       (1 to 9 flit slots ahead at 16 lanes, 1 to 4 at 8), or both. Each
       port needs at least 24 flits meeting a skip set on receive, 16 on
       transmit and 8 on both. Every flit meeting a skip set must leave
       within 28 cycles and every other one within 24. CORRECTED,
       UNCORRECTABLE, CRC_FAIL and NAK_SENT stay 0.
     - 24 and 28 cycles
   * - ct_skip_met_mixed_a8_skew0, ct_skip_met_mixed_b8_skew_max
     - As the skip_met_mixed runs with CT_CTRL = 3 from link-up, at zero
       skew (a8) and at the largest (b8). Nothing may be nullified, both
       x_CT_GOOD must count some flits, and the neighbors see no failed
       flit, gap or NAK.
     - 24 and 28 cycles
   * - replay_mixed_a8, replay_mixed_b8
     - Both neighbors saturate. In 64 rounds each drops a flit of the
       retimer and NAKs it, as in the random rounds of replay_phase. Hop A
       (a8) or hop B (b8) is at 8 lanes, with no skew and the receive clocks
       at +300 and -300 ppm (a8) or at the largest skew and -300 and +300
       ppm (b8). SKIP_INTERVAL is 256. Every replay is timed, each port needs
       64 and at least 2 NAKs in mid-payload at each cycle of its slot,
       NAK_RCVD must equal the NAKs sent and no replay timer may expire.
     - 26 cycles at the 16-lane port, 32 at the 8-lane one
   * - ct_nak_mixed_a8, ct_nak_mixed_b8, ct_nak_width8
     - ct_nak with hop A, hop B or both at 8 lanes, with the lead and
       offset range of the widths. Each port has 64 NAKs and must send at
       least one nullified copy that a NAK met.
     - 26 cycles at 16 lanes, 32 at 8
