# Meuse-RT

Meuse-RT is a retimer chiplet for a proprietary die-to-die link. It sits
between a compute die (port A) and an I/O die (port B), terminates the link
layer of each hop and forwards 256-byte flits of up to four protocol stacks
between two ports of 16 data lanes and 2 spares at 14.4 GT/s. Each hop has
its own CRC, Reed-Solomon check, sequence numbers, go-back-N replay and
credits, so each neighbor sees an ordinary link partner.

```
 a_rx -> rxln_a -> rxeb_a => fdec_a, lrx_a -> sfb_ab -> txs_b -> ftx_b -> b_tx
                                               rply_b
 a_tx <- ftx_a <- txs_a <- sfb_ba <- lrx_b, fdec_b <= rxeb_b <- rxln_b <- b_rx
          rply_a
 trn_a  sb_a       lpc   csr (APB, sideband access)            trn_b  sb_b
```

## Release 1.0

Release 1.0 is the RTL of commit 30716e6. Main has since gained the
cut-through mode, which is not part of the release (see Cut-through mode
below). It changes mrt_txs, mrt_sfb, mrt_lrx, mrt_trn, mrt_csr, mrt_port and
mrt_top and adds constants to two include files, and the mode is off after
reset. Main has also moved the logic that mrt_port and mrt_top held between
their units into mrt_port_glue, with no change of behaviour, so that every
gate of the design is in a unit layout.

The release misses the layout target. make pnr of the release RTL left
mrt_ftx, mrt_rxln and mrt_sfb without a detailed route. The present RTL
routes every unit but mrt_sfb (Place and route, and Known issues, Detailed
route of mrt_sfb).

At 8 lanes clean flits now take at most 24 cycles, the limit, at every
transmit slot phase and elastic buffer depth, with no margin at the largest
skew (make test, tb_fwd land_phase_width8_skew0, land_phase_width8_skew_max,
latency_eb4_width8, latency_eb16_width8 and fix_latency_width8). The transmit
scheduler holds back NOPs while a landing flit it could send waits for its
decision, and mrt_ftx leaves idle in the read phase of the store-and-forward
buffer. The specification has adopted three same-cycle rules of the transmit
path: an ACK in the cycle of a replay read does not stop the read, a NAK takes
back only a slot whose first beat has not entered mrt_ftx, and the first
replay read may wait up to four cycles for the read port. Delivery and the
replay bound do not depend on them.

make synth and make gate ran on the release RTL. Known issues lists every
other known weakness and failing test, none of them a data corruption or a
hang. Everything under Features is in the release, and every latency,
replay and throughput figure of Measured results meets its limit at both
widths.

## Features

- Per-lane bit alignment and deskew up to 64 UI, lane reversal and spare
  lanes found from training sets, degrade to 8 lanes, per-lane scrambling.
- Elastic buffer per port with gray pointers and read-side skip deletion and
  insertion, depth 8 by default.
- RS(128,124) syndromes per beat and correction of up to two symbol errors per
  codeword in the retimer, in order and without replay, with the CRC of a
  corrected flit checked by a linear update. CRC-32 per beat, sequence check
  with one NAK per error event, cumulative ACK on every flit, replay timer.
- Store-and-forward buffer of 64 flits per direction in SRAM, with flop
  landing storage that serves reads until the RAM copy is written, per-stack
  queues, four reserved entries per stack, a shared pool with per-stack caps
  and cumulative credits.
- Replay ring of 64 descriptors per port with its own pointers, go-back-N,
  NAK take-back of slots not yet on the wire.
- Transmit scheduler with deficit round robin over stacks, NOPs, skip sets,
  header rewrite and the CRC carried across by a linear update. No NOP starts
  while a flit it could send has landed on the other port and awaits its
  decision.
- Link training, retrain of one hop with state kept, link down after repeated
  retrains without progress, fresh or kept state agreed at training.
- Sideband at 112.5 Mb/s with CRC-8, acknowledgment, retry and resync after a
  reset of one end. Register access over APB4 and both sidebands, counters,
  error log and interrupt.
- Low-power idle of the whole retimer, coordinated across both ports, with
  wake from either neighbor or a register write.

Known issues lists missed targets, weaknesses and failing tests.

### Cut-through mode (not in release 1.0)

A later version adds nullified flits and a cut-through mode. A port drops a
nullified flit from its neighbor without a NAK and counts it, and with
CT_CTRL set per direction a transmit port starts a flit that is still
arriving on the other port and nullifies it at its last beat if the retimer
does not keep it clean. The mode is off after reset. Its RTL and tests are
in the tree, and make test checks its latency goal of 18 cycles at 16 lanes
and 20 at 8 lanes for a clean flit with empty queues at every slot phase,
at EB_DEPTH 4, 8 and 16 and at zero and the largest skew (tb_fwd ct_flow
runs), and the limits of the store-and-forward mode with the mode on
(ct_fix_latency runs). Measured results gives the latency of both modes
side by side, phase by phase. make synth of the whole design has no
negative slack. make pnr routes mrt_txs, which holds most of the mode, and
mrt_lrx, mrt_trn and mrt_csr with no DRC violation and no negative slack,
and mrt_sfb stops at global route with no negative slack (Synthesis, Place
and route).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | Verilog-2005 RTL, include files in rtl/include, file list rtl/mrt.f, checked builds in rtl/builds.txt |
| dv/ | testbenches (dv/tb), bound checkers (dv/chk), proofs (dv/formal), protocol models (dv/model), run lists, mutant table and test inputs (dv/tests) |
| doc/ | specification (interface.rst), architecture, design review, models, known issues |
| sw/include/ | register header for software |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |
| scripts/ | table and vector generators, test, model and mutant runners |

## Test command

CI runs `.ci/run`, which installs what it needs and then runs

```
make lint test elab coverage formal mutants
```

and prints the wall and CPU time of each target.

`scripts/run_tests.sh tb_fwd` runs one run list, and `RUNS="flow stall"` in the
environment narrows it to the named runs. `BUILD_DIR` sets the build folder and
`JOBS` the number of compiles and runs at once (all cores by default). The
builds and runs go to one make, so the runs of a build start as soon as it is
built, and the builds of the largest testbenches start first. `make lint` lints
the builds of rtl/builds.txt in parallel, `LINT_JOBS` at a time.

Every compile goes through ccache, which must be on PATH (`.ci/run` installs
it). The cache is kept in build/ccache (`CACHE_DIR` moves it), so the Verilator
runtime is compiled once, and a mutant build of `make mutants` compiles again
only the files that its fault changes. The unit testbenches with short runs
and the one-run tb_fwd build with `NUM_STACKS=1` are compiled without
optimization, the other builds at -O1. `scripts/model_bundles.py` compiles the
small files of a model together, because every compile loads a precompiled
header of up to 100 MB, and in the builds at -O1 it leaves unoptimized only the
files that hold nothing but test code (initial blocks and the methods of the
`*_tests` classes of tb_fwd). The whole `.ci/run` must stay under 10,000 CPU-s,
so that it ends within two hours on 2 cores. Its last run, on a clean clone
with an empty HOME and an empty compile cache on 8 cores, beside a make synth
and two small layout runs, passed in 832 s and about 4,900 CPU-s: make lint
11 s (45 CPU-s), make test 605 s (3,765, 610 runs passed and 6 long runs
skipped), make elab 13 s (65), make coverage 5 s (5), make formal 130 s
(688) and make mutants 68 s (333). The CPU time of a run grows when the
cores are shared, so these are upper figures.

Every run starts from random flop values (`+verilator+rand+reset+2`) with
its own `+verilator+seed`, a checksum of its testbench and run name, so the
initial state differs from run to run and a failure reproduces. The seed is
the first line of the run's log.

`make test` builds every testbench with Verilator's line and branch points
(`--coverage-line`) and cover properties (`--coverage-user`) on the RTL
alone, and each run writes its own data file to `build/tests/coverage`.
`make coverage` merges them with `verilator_coverage`, prints the line and
branch figures of every RTL file, unit and the total, and fails below 90 % of
either in a unit or the total. It also prints the count of every cover point
(`cp_` name) of the test plan and fails if one is absent or zero.
Excluded lines are listed with their reasons in
dv/tests/coverage_exclusions.txt. scripts/coverage_report.py states what
counts as a line and a branch, and leaves the merged data and annotated
sources in the build folder. `scripts/run_tests.sh` alone builds without
coverage unless `COVERAGE=1` is set.

`make mutants` applies every row of the fault table dv/tests/mutants.tsv to
its own copy of the tree, builds only the row's unit testbench and expects
the named run to fail. It takes the unmutated results from the `make test`
just before it.

`make formal` runs the SymbiYosys proofs of dv/formal. Other targets run
outside CI: `make model` (rumur protocol models), `make test-long` (the long target runs),
`make synth` (synthesis of mrt_top and timing at floorplan), `make gate`
(gate-level runs of the netlist of make synth) and `make pnr` (place and
route, unit by unit, of the blocks in syn/pnr_blocks.txt, from the one config
and SDC).

Constant tables and test vectors are generated by `scripts/gen_tables.py` and
`scripts/gen_vectors.py` (Python with reedsolo 1.7.0) and committed.

## Measured results

Most figures come from the top-level testbench tb_fwd, which places mrt_top
between two behavioral link partners with round trips of 12 flit times on hop
A and 35 on hop B. Its runs use the default build (EB_DEPTH 8) unless the run
list gives other parameters, and the elastic buffer rows come from the unit
testbench tb_rxeb. Latency is counted in clk cycles from the receive word in
which a flit's first beat is complete on every lane to its first beat on
x_tx_data, as in the specification. The specification's latency limits hold
at 16 lanes, at 8 lanes and with the two hops at different widths, and the
forwarding latency rows below measure them in each of these cases.

The Make target column names the target that runs each run. A single run can
be repeated with `RUNS=name scripts/run_tests.sh tb_fwd`, and a `_long` run
needs `LONG=1` as well. The make test figures are those of the last `.ci/run`
on the present RTL. The rows by slot phase, and those with cut-through on,
were read from the `latency by slot phase` lines of its logs (Test plan,
Latency and replay at the ports) and agree with the runs of tb_fwd alone
that first gave them. Each gives the best to worst latency over both
transmit ports at slot phases 0, 1, 2 and 3 in turn, as one figure where
the two agree. The make test-long figures are from one run of the six long
runs on the present RTL (`LONG=1 RUNS=... scripts/run_tests.sh tb_fwd`).

| Target | Limit | Measured | Run | Make target | Present RTL |
|---|---|---|---|---|---|
| Forwarding latency, clean flit, zero skew, EB_DEPTH 8, each of the 4 transmit slot phases | 24 | 18 to 20 | tb_fwd/land_phase_skew0, latency_skew0 | make test | yes |
| Forwarding latency, clean flit, largest skew and bit offsets, EB_DEPTH 8, each slot phase | 24 | 18 to 20 | tb_fwd/land_phase_skew_max, latency_skew_max | make test | yes |
| Forwarding latency, clean flit, largest skew, EB_DEPTH 4, each slot phase | 24 | 18 to 20 | tb_fwd/latency_eb4 | make test | yes |
| Forwarding latency, clean flit, largest skew, EB_DEPTH 16, each slot phase | 24 | 18 to 20 | tb_fwd/latency_eb16 | make test | yes |
| Forwarding latency, skip set met on receive or transmit, EB_DEPTH 4, 8 and 16 | 28 | 18 to 20 | tb_fwd/land_phase_skew0, land_phase_skew_max, latency_eb4, latency_eb16 | make test | yes |
| Forwarding latency, flit with a corrected codeword | 36 | 27 to 29 | tb_fwd/fix_latency | make test | yes |
| Forwarding latency, flit waiting behind a corrected flit | 36 | 18 to 29 | tb_fwd/fix_latency | make test | yes |
| Forwarding latency, first clean flit after a correction backlog | 24 | 18 to 20 | tb_fwd/fix_latency | make test | yes |
| Forwarding latency at 8 lanes, clean flit, EB_DEPTH 8, each slot phase | 24 | 21 to 24 (21 to 23 at zero skew, 22 to 24 at the largest) | tb_fwd/land_phase_width8_skew0, land_phase_width8_skew_max | make test | yes |
| Forwarding latency at 8 lanes, clean flit, largest skew, EB_DEPTH 4, each slot phase | 24 | 21 to 24 | tb_fwd/latency_eb4_width8 | make test | yes |
| Forwarding latency at 8 lanes, clean flit, largest skew, EB_DEPTH 16, each slot phase | 24 | 21 to 24 | tb_fwd/latency_eb16_width8 | make test | yes |
| Forwarding latency at 8 lanes, skip set met, EB_DEPTH 4, 8 and 16 | 28 | 21 to 24 | tb_fwd/land_phase_width8_skew0, land_phase_width8_skew_max, latency_eb4_width8, latency_eb16_width8 | make test | yes |
| Forwarding latency at 8 lanes, corrected flit and those behind it | 36 | 30 to 33 corrected, 20 to 33 behind | tb_fwd/fix_latency_width8 | make test | yes |
| Forwarding latency, one hop at 8 lanes and the other at 16, clean flit, each slot phase | 24 | 18 to 20 from 16 lanes to 8, 21 to 23 from 8 lanes to 16 at zero skew and 22 to 24 at the largest skew, 21 to 24 with the receive clock offsets stepped | tb_fwd/land_phase_mixed_a8_skew0, _skew_max, land_phase_mixed_b8_skew0, _skew_max, land_offsets_mixed_a8_skew0, _skew_max, land_offsets_mixed_b8_skew0, _skew_max | make test | yes |
| Forwarding latency, one hop at 8 lanes and the other at 16, corrected flit and those behind it | 36 | 27 to 32 corrected, 18 to 30 behind | tb_fwd/fix_latency_mixed_a8_skew0, _skew_max, fix_latency_mixed_b8_skew0, _skew_max | make test | yes |
| Forwarding latency, one hop at 8 lanes and the other at 16, skip set met on receive, on transmit or both, both modes | 28 | 14 to 24 | tb_fwd/skip_met_mixed_a8_skew_max, skip_met_mixed_b8_skew0, ct_skip_met_mixed_a8_skew0, ct_skip_met_mixed_b8_skew_max | make test | yes |
| Cut-through on, one hop at 8 lanes and the other at 16, clean flit, each slot phase | 24 | 16 to 24 from 8 lanes to 16, 14 to 20 from 16 lanes to 8 | tb_fwd/ct_phase_mixed_a8_skew0, _skew_max, ct_phase_mixed_b8_skew0, _skew_max, ct_fix_latency_mixed_a8_skew0, _skew_max, ct_fix_latency_mixed_b8_skew0, _skew_max | make test | yes |
| Cut-through on, one hop at 8 lanes and the other at 16, corrected flit and those behind it | 36 | 27 to 33 corrected, 15 to 29 behind | tb_fwd/ct_fix_latency_mixed_a8_skew0, _skew_max, ct_fix_latency_mixed_b8_skew0, _skew_max, ct_fix_single_mixed_a8_skew0, _skew_max, ct_fix_single_mixed_b8_skew0, _skew_max | make test | yes |
| Receive reset in the lane-test window, at the neighbor's SDS and in every training step, hop back in ACTIVE | before the 65,536-cycle step timeout (testbench bound 20,000 cycles) | 2,139 to 2,167 cycles in the window, 4,007 to 4,298 at the SDS, 143 to 4,267 over all steps | tb_fwd/retrain_rx_reset_lane_a, _lane_b, _align_a, _align_b, retrain_rx_reset_steps | make test | yes |
| Lane counters after lane tests cut short by a disable, a TRN_DOWN or a receive reset | errors of completed lane tests only | 0 on a clean channel | tb_fwd/lane_test_cut_en_a, _en_b, lane_test_cut_trn_down, lane_test_rx_reset_at_limit, lane_test_quick_reenable_a, _reenable_b, _trn_down, _rx_reset (new lane test at once after the cut) | make test | yes |
| Clean flit by slot phase 0, 1, 2 and 3, store-and-forward, 16 lanes, EB_DEPTH 8, zero skew | 24 | 18 to 20, 18 to 20, 18 to 20, 19 to 20 | tb_fwd/latency_skew0, land_phase_skew0 | make test | yes |
| Clean flit by slot phase, cut-through on, 16 lanes, EB_DEPTH 8, zero skew | 18 (goal) | 13 to 16, 15, 13 to 14, 13 to 14 | tb_fwd/ct_flow | make test | yes |
| Clean flit by slot phase, store-and-forward, 16 lanes, EB_DEPTH 8, largest skew | 24 | 18 to 20, 18 to 19, 18 to 20, 19 | tb_fwd/latency_skew_max, land_phase_skew_max | make test | yes |
| Clean flit by slot phase, cut-through on, 16 lanes, EB_DEPTH 8, largest skew | 18 (goal) | 13 to 16, 14 to 15, 14, 13 to 14 | tb_fwd/ct_flow_skew_max | make test | yes |
| Clean flit by slot phase, store-and-forward, 16 lanes, EB_DEPTH 4, largest skew | 24 | 18 to 20, 18 to 19, 18 to 20, 19 | tb_fwd/latency_eb4 | make test | yes |
| Clean flit by slot phase, cut-through on, 16 lanes, EB_DEPTH 4, largest skew | 18 (goal) | 13 to 16, 15, 14, 13 to 14 | tb_fwd/ct_flow_eb4 | make test | yes |
| Clean flit by slot phase, store-and-forward, 16 lanes, EB_DEPTH 16, largest skew | 24 | 18 to 20, 18 to 19, 18 to 20, 19 | tb_fwd/latency_eb16 | make test | yes |
| Clean flit by slot phase, cut-through on, 16 lanes, EB_DEPTH 16, largest skew | 18 (goal) | 13 to 16, 15, 14, 13 to 14 | tb_fwd/ct_flow_eb16 | make test | yes |
| Clean flit by slot phase, store-and-forward, 8 lanes, EB_DEPTH 8, zero skew | 24 | 21 to 23 at each phase | tb_fwd/land_phase_width8_skew0 | make test | yes |
| Clean flit by slot phase, cut-through on, 8 lanes, EB_DEPTH 8, zero skew | 20 (goal) | 16 to 17, 15 to 17, 15 to 17, 15 to 19 | tb_fwd/ct_flow_width8 | make test | yes |
| Clean flit by slot phase, store-and-forward, 8 lanes, EB_DEPTH 8, largest skew | 24 | 22 to 24 at each phase | tb_fwd/land_phase_width8_skew_max | make test | yes |
| Clean flit by slot phase, cut-through on, 8 lanes, EB_DEPTH 8, largest skew | 20 (goal) | 16 to 17, 14 to 16, 13 to 20, 13 to 19 | tb_fwd/ct_flow_width8_skew_max | make test | yes |
| Clean flit by slot phase, store-and-forward, 8 lanes, EB_DEPTH 4, largest skew | 24 | 21 to 24 at each phase | tb_fwd/latency_eb4_width8 | make test | yes |
| Clean flit by slot phase, cut-through on, 8 lanes, EB_DEPTH 4, largest skew | 20 (goal) | 16 to 17, 14 to 16, 13 to 20, 13 to 19 | tb_fwd/ct_flow_eb4_width8 | make test | yes |
| Clean flit by slot phase, store-and-forward, 8 lanes, EB_DEPTH 16, largest skew | 24 | 21 to 24 at each phase | tb_fwd/latency_eb16_width8 | make test | yes |
| Clean flit by slot phase, cut-through on, 8 lanes, EB_DEPTH 16, largest skew | 20 (goal) | 16 to 17, 14 to 16, 13 to 15, 13 to 19 | tb_fwd/ct_flow_eb16_width8 | make test | yes |
| Clean flit by slot phase in the store-and-forward part of the cut-through runs, EB_DEPTH 4, 8 and 16 | 24 | 18 to 20, 18 to 19, 18 to 20, 18 to 20 at 16 lanes, 21 to 24, 21 to 24, 21 to 24, 21 to 23 at 8 | tb_fwd/ct_flow, ct_flow_skew_max, ct_flow_eb4, ct_flow_eb16 and their _width8 runs | make test | yes |
| Cut-through on, skip set met, EB_DEPTH 4, 8 and 16 | 28 | 13 to 15 at 16 lanes (none met at phase 1), 13 to 16 at 8 (none met at phase 0) | tb_fwd/ct_flow, ct_flow_skew_max, ct_flow_eb4, ct_flow_eb16 and their _width8 runs | make test | yes |
| Cut-through on, flit with a corrected codeword and flits behind it, 16 lanes | 36 | 27 to 29 corrected, 13 to 29 behind | tb_fwd/ct_fix_latency | make test | yes |
| Cut-through on, flit with a corrected codeword and flits behind it, 8 lanes | 36 | 30 to 34 corrected, 17 to 34 behind | tb_fwd/ct_fix_latency_width8 | make test | yes |
| Cut-through on, other clean flits of the correction bursts | 24 | 13 to 23 at 16 and at 8 lanes | tb_fwd/ct_fix_latency, ct_fix_latency_width8 | make test | yes |
| Cut-through on, skip set met in the correction bursts | 28 | 13 to 20 at 16 lanes, 15 to 22 at 8 | tb_fwd/ct_fix_latency, ct_fix_latency_width8 | make test | yes |
| Corrected header symbols (bytes 0 to 3) forwarded from the landing, from the RAM and as replays | every copy right | 29 of 29 right | tb_fwd/land_header | make test | yes |
| Too-early closing beats after elastic buffer restarts beside skip sets (25 restarts) | NAK, PROTO_ERR, log code 0x0F, nothing lost | 7 counted, 21 NAKs, nothing lost | tb_fwd/frame_eb_near_skip_a | make test | yes |
| ACK, NAK or credit outside the window, credit stack out of range, NOP behind E, at both ports | field ignored, PROTO_ERR, logged | as specified | tb_fwd/proto_errors, proto_errors_stacks2 | make test | yes |
| Payload share of transmit slots, 4 stacks, +200 ppm, 50,000 slots | 97 % | 100 % at both ports | tb_fwd/throughput_plus_long | make test-long | yes |
| Payload share of transmit slots, 4 stacks, -200 ppm, 50,000 slots | 97 % | 100 % at both ports | tb_fwd/throughput_minus_long | make test-long | yes |
| Bit error rate 1e-6 plus bursts, 100,000 flits: lost, duplicated, reordered | none | none of 100,056 | tb_fwd/errors_long | make test-long | yes |
| Payload share of transmit slots, 4 stacks, +200 and -200 ppm, 50,000 slots, cut-through on (no flit is cut through under saturation) | 97 % | 100 % at both ports in both runs | tb_fwd/ct_throughput_plus_long, ct_throughput_minus_long | make test-long | yes |
| Bit error rate 1e-6 plus bursts, 100,000 flits, cut-through on: lost, duplicated, reordered | none | none of 100,003, 12,518 and 12,532 flits cut through good | tb_fwd/ct_ber_long | make test-long | yes |
| Replay after a NAK at the ports, 16 lanes (12 core cycles after acceptance) | 26 | 22 (43 NAKs, and 102 NAKs with cut-through on in ct_ber_long) | tb_fwd/errors_long, ct_ber_long | make test-long | yes |
| Replay after a NAK at the ports, 8 lanes | 32 | 25 (1 NAK) | tb_fwd/errors_width8 | make test | yes |
| Replay after a NAK at the ports, NAK at every cycle of the transmit slot, with skip sets of the interval ahead of the replay at each, 16 lanes | 26 | 22 | tb_fwd/replay_phase | make test | yes |
| Replay after a NAK at the ports, NAK at every cycle of the transmit slot, with skip sets of the interval ahead of the replay at each, 8 lanes | 32 | 27 | tb_fwd/replay_phase_width8 | make test | yes |
| Replay after a NAK at the ports, 8 lanes after a degrade in mid-traffic | 32 | 25 (8 NAKs) | tb_fwd/degrade8 | make test | yes |
| Replay after a NAK at the ports, one hop at 8 lanes and the other at 16, NAK at every cycle of the slot | 26 at the 16-lane port, 32 at the 8-lane port | 22 at the 16-lane port, 25 and 26 at the 8-lane port | tb_fwd/replay_mixed_a8, replay_mixed_b8 | make test | yes |
| Payload share of transmit slots on hop B at 8 lanes after a degrade, 4,000 slots | none | 100 % | tb_fwd/degrade8 | make test | yes |
| Elastic buffer, +300, -300 and 0 ppm, depths 4, 8 and 16, 16 and 8 lanes, skip intervals 256 and 1,024, eight start phases | no overflow or underflow | held, no flag in 36 runs | tb_rxeb/d*_ppm*_int256, d*_ppm*_int1024 | make test | yes |
| Elastic buffer at the largest specified offset, 265 ppm at 3,333 and 215 ppm at 4,096 | no overflow or underflow | held, no flag in 10 runs | tb_rxeb/*265*, *215* | make test | yes |
| Elastic buffer past the specified offset (300 ppm at 3,333 and 4,096, 1,500 ppm) | every wrong beat flagged | no unflagged wrong beat in 32 runs | tb_rxeb/*300_int3333, *int4096, *past* | make test | yes |
| Line and branch coverage of the RTL over the make test runs (every unit at least 93.9 % of lines and 96.4 % of branches) | 90 % | 99.0 % of lines, 99.2 % of branches | every make test run | make test, then make coverage | yes |
| Planted faults of dv/tests/mutants.tsv, each killed by the run it names | every row | 43 of 45 killed, M037 and M046 waived as equivalent | the run named in each row | make mutants | yes |
| Proofs of dv/formal, at the depths of the table under Proofs | every task passes | 31 of 31 | every task of dv/formal | make formal | yes |
| Synthesis of mrt_top, data-path setup (WC) and hold (BC) at floorplan, ideal clocks | no negative slack | +146 ps and +31 ps on clk, 531,328 cells | mrt_top | make synth | yes |
| Flops whose asynchronous reset is reached from another clock domain | none | none | mrt_top | make synth | yes |
| Layout per unit, setup and recovery (WC), hold and removal (BC) | every net routed, no DRC violation, no negative slack | mrt_trn, mrt_rxeb, mrt_sb, mrt_lpc, mrt_port_glue, mrt_rst_sync, mrt_rply, mrt_fdec, mrt_lrx, mrt_csr, mrt_ftx, mrt_txs and mrt_rxln routed with 0 DRC and no negative slack, mrt_sfb at global route with no negative slack (not routed, missed) | units of syn/pnr_blocks.txt | make pnr | yes |

`make model` has twelve runs: the hop protocol model in nine
configurations (five with nullified flits, four of those with cut-through),
the transmit pipeline model with and without the tentative flit of
cut-through, and a trace check that replays random traces of mrt_txs and
mrt_rply in the pipeline model cycle by cycle, seven of its thirteen traces
with cut-through on. All twelve pass. The trace check follows every trace to
the end, and its traces meet 37 NAKs in the cycle that loads beat 3 of a
cut-through flit, where the flit must be nullified. Each check takes under
three minutes with `MODEL_THREADS=2`. The transmit pipeline model gives
a worst replay of 9 cycles at 16 lanes and 11 at 8 lanes from the NAK's
acceptance, as do tb_txs replay_worst16_busy and replay_worst8.

`make formal` runs every task of the proofs in dv/formal as its own sby job,
`FORMAL_JOBS` at a time (the core count by default), and fails unless each
one reports PASS within `FORMAL_LIMIT` seconds (900 by default). `PROOFS`
narrows it to the named .sby files. The test plan (Proved properties) pairs
each proved property with the bound checker assertion that repeats it in
every run containing the unit. The table below is one whole `make formal
FORMAL_JOBS=4`, which passed all 20 tasks in 17 minutes of wall time and
1,628 s of process time in all. The machine was shared with other jobs at a
load average of 13 to 25 on 8 cores, so the wall times are about twice what
a free core would take. The process time is the one sby reports in its
summary, and the steps are those at which each cover was reached. The four
mrt_rxeb pause tasks came after that run. Their rows are from `make formal
PROOFS=dv/formal/mrt_rxeb.sby FORMAL_JOBS=3` on the same shared machine,
which passed all 12 mrt_rxeb tasks with 719 s of process time, 120 s of it
in the pause tasks. In the last `.ci/run` make formal passed all 31 tasks in
708 s and 1,884 CPU-s, at 3 jobs on 8 cores beside three layout runs. The mrt_sfb rows are from `make formal PROOFS=dv/formal/mrt_sfb.sby
FORMAL_JOBS=2` after mrt_sfb was changed to hold only a clean cut-through
decision, which passed all five tasks in 182 s of wall time. The equivalence
proofs of mutant rows M046 (mrt_txs_m046) and M037 (mrt_lrx_m037), two abc
pdr tasks each of 2 to 16 s, have no rows.

| Task | Engine | Depth | Result | Wall time | Process time |
|---|---|---|---|---|---|
| mrt_lrx seq8 | smtbmc yices, k-induction | 3 | proved | 54 s | 23 s |
| mrt_lrx seq3 | smtbmc yices, k-induction | 3 | proved | 82 s | 36 s |
| mrt_lrx ack8 | smtbmc yices, k-induction | 3 | proved | 348 s | 162 s |
| mrt_lrx ack3 | smtbmc yices, k-induction | 3 | proved | 260 s | 124 s |
| mrt_lrx cover_seq | smtbmc yices, cover | 40 | 4 covers reached (steps 8, 21, 28, 36) | 136 s | 73 s |
| mrt_lrx cover_fix | smtbmc yices, cover | 24 | 3 covers reached (steps 17, 19, 19) | 62 s | 32 s |
| mrt_lrx cover_ack | smtbmc yices, cover | 28 | ACK bound cover reached (step 22) | 824 s | 378 s |
| mrt_rply seq8 | smtbmc yices, k-induction | 6 | proved | 17 s | 9 s |
| mrt_rply seq3 | smtbmc yices, k-induction | 6 | proved | 37 s | 16 s |
| mrt_rply cover3 | smtbmc yices, cover | 30 | 3 covers reached (steps 9, 11, 11) | 4 s | 1 s |
| mrt_rxeb d4_full | abc bmc3, bounded | 80 | no failure to depth 80 (bounded) | 97 s | 42 s |
| mrt_rxeb d4_half | abc bmc3, bounded | 80 | no failure to depth 80 (bounded) | 104 s | 46 s |
| mrt_rxeb d8_full | abc bmc3, bounded | 80 | no failure to depth 80 (bounded) | 265 s | 113 s |
| mrt_rxeb d8_half | abc bmc3, bounded | 80 | no failure to depth 80 (bounded) | 209 s | 87 s |
| mrt_rxeb d4_full_cover | smtbmc yices, cover | 80 | 4 covers reached (steps 21, 22, 25, 28) | 25 s | 15 s |
| mrt_rxeb d4_half_cover | smtbmc yices, cover | 80 | 4 covers reached (steps 25, 31, 64, 70) | 298 s | 140 s |
| mrt_rxeb d8_full_cover | smtbmc yices, cover | 80 | 4 covers reached (steps 21, 22, 25, 28) | 26 s | 17 s |
| mrt_rxeb d8_half_cover | smtbmc yices, cover | 80 | 4 covers reached (steps 25, 31, 64, 70) | 447 s | 238 s |
| mrt_rxeb d4_full_pause | abc bmc3, bounded | 80 | no failure to depth 80 (bounded) | 33 s | 22 s |
| mrt_rxeb d4_half_pause | abc bmc3, bounded | 80 | no failure to depth 80 (bounded) | 55 s | 35 s |
| mrt_rxeb d4_full_pause_cover | smtbmc yices, cover | 80 | 3 covers reached (steps 43, 43, 49) | 34 s | 26 s |
| mrt_rxeb d4_half_pause_cover | smtbmc yices, cover | 80 | 3 covers reached (steps 47, 47, 55) | 46 s | 37 s |
| mrt_sfb bmc | abc bmc3, bounded | 14 | no failure to depth 14 (bounded) | 60 s | 52 s |
| mrt_sfb cover | smtbmc yices, cover | 16 | 4 covers reached (steps 5, 7, 12, 13) | 14 s | 12 s |
| mrt_sfb ct | abc bmc3, bounded | 20 | no failure to depth 20 (bounded) | 166 s | 144 s |
| mrt_sfb ct_cover | smtbmc yices, cover | 16 | 8 covers reached (steps 8, 8, 8, 8, 9, 9, 10, 12) | 19 s | 15 s |
| mrt_sfb ct_order | abc bmc3, bounded | 14 | no failure to depth 14 (bounded) | 54 s | 45 s |

With 3-bit sequence numbers the sequence space wraps every 8 flits and a
sender may have at most 3 flits unacknowledged. The mrt_lrx harness drives
back-to-back flits with free headers, verdicts and correction results, so
corrected flits come in any order with clean ones, and checks that every
closing beat is decided once, in arrival order, on its corrected header, that
only the flit E is committed and a good flit E with a credit always is, that
a flit behind E is dropped as a duplicate and one ahead of E is NAKed. The
CRC of the flit and the correction check mrt_lrx_fix are cut, and the harness
gives mrt_lrx_fix only its port timing, so the correction arithmetic itself
is left to tb_lrx. The ack tasks add the ACK bounds. Their sfb stub writes
kept flits no later than the sfb copy engine (5 cycles after the decision, or
4 after the previous write), and the proof shows that a kept flit that finds
no copy waiting is named by the ACK within 6 cycles of its decision, and
every kept flit, behind a correction or not, within 17 cycles of its closing
beat. mrt_rply, at
RPLY_DEPTH 5, never lets more than 3 flits go unacknowledged, replays and
frees its descriptors in push order, and frees the last descriptor an ACK
covers at most RPLY_DEPTH + 1 cycles after the ACK. The mrt_sfb harness
keeps a shadow of every entry and of each stack queue and checks that the
credits of each stack stay within its reserve and cap, that every entry is
free, queued on exactly one stack, handed out or held by a stream, that each
stack gives its entries back in commit order, and that the flush drain
drops exactly the flits queued at the flush. That check is bounded, at
SFB_DEPTH 10 to depth 14, which its cover task shows to reach a full buffer,
a stack at its reserve and cap with the pool exhausted, and a flush. Its ct
task lands beats and stands in for mrt_txs with the rules of its
cut-through handshake. To depth 20 it shows that a stream holds a flit only
when its decision is clean, that a held flit is never handed out from its
queue until its copy settles, that a good copy counts as a pop, that a
nullified one is back at the head of its queue, that stream beats are the
unpatched receive beats, and that no write or release reaches an entry or
landing slot being read. ct_order shows to depth 14 that a rejoin never
passes an earlier flit of its stack. The mrt_rxeb harness
steps clk and rx_clk in half periods of one formal clock and drifts them by
up to half a beat per skip interval. To depth 80 (40 core cycles), at
EB_DEPTH 4 and 8 and at 16 and 8 lanes, it shows that every read falls
inside the safe window, that no overflow or underflow is flagged, that skip
sets are deleted only at a fill of 5 or more and repeated only below 3, and
that beats leave once and in order. Its pause tasks, at EB_DEPTH 4 and
without drift, also let reading stop and start and the writer stop for at
least 12 cycles while reading is stopped. They show that a stopped read side
is below the low watermark once the write pointer has stood still for 12
cycles, and that no beat written before a pause is delivered after it. The
limits of each proof are listed in Known issues.

### Synthesis

`make synth` synthesizes mrt_top at default parameters with Yosys (slang
front end, module by module) for ASAP7, with the 16 store-and-forward RAMs
as fakeram7_64x256 macros, and times it after floorplan with ideal clocks
and no wire parasitics. Setup is checked at the slow corner (WC) and hold at
the fast corner (BC), on data paths only. Recovery and removal are left out,
because the reset nets are not buffered before placement. The same run
checks the reset domain crossings of the netlist (syn/reset_crossings.tcl).
The asynchronous reset or set pin of a flop on clk may be reached only from
rst_n and from flops on clk. That of a flop on a receive clock may be reached
from its own receive reset port (a_rx_rst_n for a_rx_clk), from rst_n and the
core reset synchronizer, and from flops on the same receive clock. The target
ends with scripts/synth_table.py, which reads the flow's statistics and slack
reports and prints the cells and area of every unit instance (helper modules
count with the unit that holds them), the worst slack per clock and the
number of flops that break the reset rule, with the first ten by name. After
printing it fails on a negative slack, a nonzero total negative slack or any
such flop, and before that on a missing report or section and on any line it
cannot parse.

The table below is the output of make synth on the present RTL. The
instances are named from mrt_top, so u_port_a holds the units of port A and
u_sfb_ab the store-and-forward buffer from port A to port B. mrt_lpc,
mrt_port_glue and mrt_rst_sync fall below the flow's keep size and are
flattened into mrt_top, as is the port wrapper mrt_port, so their cells count
as the own logic of mrt_top.

| Module | Instance | Cells | Area (um2) | Share of cells |
|---|---|---|---|---|
| mrt_sb | u_port_a.u_sb | 2,961 | 432 | 0.6 % |
| mrt_sb | u_port_b.u_sb | 3,013 | 439 | 0.6 % |
| mrt_trn | u_port_a.u_trn | 10,405 | 1,371 | 2.0 % |
| mrt_trn | u_port_b.u_trn | 10,435 | 1,374 | 2.0 % |
| mrt_fdec | u_port_a.u_fdec | 17,289 | 2,169 | 3.3 % |
| mrt_fdec | u_port_b.u_fdec | 17,282 | 2,164 | 3.3 % |
| mrt_txs | u_port_a.u_txs | 31,306 | 4,622 | 5.9 % |
| mrt_txs | u_port_b.u_txs | 31,578 | 4,675 | 5.9 % |
| mrt_ftx | u_port_a.u_ftx | 22,134 | 3,213 | 4.2 % |
| mrt_ftx | u_port_b.u_ftx | 21,529 | 3,159 | 4.1 % |
| mrt_rxeb | u_port_a.u_rxeb | 26,286 | 3,631 | 4.9 % |
| mrt_rxeb | u_port_b.u_rxeb | 26,286 | 3,631 | 4.9 % |
| mrt_rply | u_port_a.u_rply | 8,128 | 1,028 | 1.5 % |
| mrt_rply | u_port_b.u_rply | 8,127 | 1,027 | 1.5 % |
| mrt_rxln | u_port_a.u_rxln | 46,717 | 6,848 | 8.8 % |
| mrt_rxln | u_port_b.u_rxln | 47,035 | 6,888 | 8.9 % |
| mrt_csr | u_csr | 26,594 | 3,470 | 5.0 % |
| mrt_lrx | u_port_a.u_lrx | 24,203 | 3,189 | 4.6 % |
| mrt_lrx | u_port_b.u_lrx | 24,116 | 3,181 | 4.5 % |
| mrt_sfb | u_sfb_ab | 62,791 | 23,939 | 11.8 % |
| mrt_sfb | u_sfb_ba | 61,935 | 23,905 | 11.7 % |
| mrt_top | mrt_top (own logic) | 1,178 | 136 | 0.2 % |
| mrt_lpc | flattened into its parent | - | - | - |
| mrt_port_glue | flattened into its parent | - | - | - |
| mrt_rst_sync | flattened into its parent | - | - | - |
| mrt_top | total | 531,328 | 104,491 | 100 % |

| Check | Corner | Clock | Slack (ps) |
|---|---|---|---|
| setup | WC | a_rx_clk | +1,069 |
| hold | BC | a_rx_clk | +31 |
| setup | WC | b_rx_clk | +1,057 |
| hold | BC | b_rx_clk | +31 |
| setup | WC | clk | +146 |
| hold | BC | clk | +31 |
| setup total | WC | all | 0 |
| hold total | BC | all | 0 |

The landing storage (mrt_sfb_land, inside mrt_sfb) took 45,395 and 45,211
cells (9,750 and 9,700 um2) in the two directions in an earlier make synth
run, and its RTL has not changed since. Before it was rebuilt it took
184,274 and 186,371 cells (about 21,800 um2 each).

The worst setup slack on clk, +146 ps, is the bound of 300 ps on the gray
write pointer of the elastic buffer into its first synchronizer stage
(syn/constraints.sdc), which covers every bit of the pointer. In make synth
of the release RTL the worst path timed against the clk period ended at the
write data of a store-and-forward RAM with +496 ps. It starts at the active
flag of mrt_trn and runs through the round robin of mrt_txs, the read entry,
the landing lookup, the beat-pair select and its patch. That path carries no
wire delay yet. In the mrt_sfb layout its part inside the unit is the worst
path of the unit (Known issues, Timing of the landing read path). The reset
crossing check finds no flop on the present RTL. On the release RTL it finds
the read side of mrt_rxeb and the clk side of mrt_rxln_cross cleared from
the receive reset (two flops in a run of mrt_rxeb alone).

make synth took about 22 minutes on this machine beside a CI run and two
small layout runs.

`make gate` simulates the netlist of make synth (1_2_yosys.v) with the ASAP7
cell models and the RAM model of dv/models, in two runs of scripts/gate.sh.
In the first, syn/gate_top_tb.v starts mrt_top in Icarus with every flop,
latch and RAM word at X. The PHY inputs are idle (zero data, no detect), the
sideband inputs low and APB idle, and all three clocks run, the receive
clocks 270 ppm off clk. Every reset is held for 16 cycles and then released.
In reset each output must hold its reset value from the specification, and
after release every output port must be 0 or 1 at both edges of each clk
cycle. We count every output port as a control output here, the transmit
data and prdata included, because the specification gives each of them a
reset value and drives each from a flop. A read of ID at the end shows that
the core has left reset.

The second run is tb_top linkup in Verilator, with the netlist in place of
the RTL and without the bound checkers, which look at RTL signals. Icarus
cannot compile tb_top (unpacked structs and `inside`). Verilator 5.052
accepts the cell models, their UDP tables included, and ignores their timing
checks, but they give about three times the C++ code of plain logic (13 MB
for the 10,471 cells of mrt_trn), which is too much at the size of mrt_top.
Yosys therefore first replaces every cell except the clock gate by its
Liberty function, in the build folder. When this mapping was set up, each of
the 192 cells with a Liberty function was simulated against its cell model
in Verilator for 200,000 random input steps without a mismatch. That
comparison is not part of make gate.

make gate passed both runs on the netlist of the present RTL (531,328 cells)
in about 9 minutes beside a CI run, with link-up after 3,057 cycles, 3,010
and 3,011 good flits and no bad one at the neighbors, and every output known
from X. The Icarus run goes on while Verilator builds.

| Run | Simulator | clk cycles | Result |
|---|---|---|---|
| From X, idle inputs | Icarus 13 | 16 in reset, 410 after | reset values as specified, every output known at all 820 edges, ID read 0x4D525401 |
| tb_top linkup, +seed=1 | Verilator 5.052 | about 15,300 | both hops ACTIVE after 3,057 cycles, 3,000 flits at each neighbor, none bad |

### Place and route

`make pnr` takes each unit of syn/pnr_blocks.txt through the stock OpenROAD
flow on its own, from the same syn/config.mk and syn/constraints.sdc. The
units together hold all the logic of the design, because mrt_top and
mrt_port only connect units. The logic between the units of a port is in
mrt_port_glue, and the three reset synchronizers of mrt_top are instances of
mrt_rst_sync, which is laid out once. Every
clock of a unit runs at 2,222 ps. Its ports get input and output delays of
30 % of the period as the maximum and 5 % as the minimum, against clk or, for
the lane data and beats of mrt_rxln and mrt_rxeb, against rx_clk. An input
that comes from another unit is timed with the clock latency ignored at both
ends, because in the chip its launching flop sits on the same clock tree as
the capturing one (syn/constraints.sdc). The reset inputs of a unit (rst_n,
and rx_rst_n of mrt_rxeb and mrt_rxln) come from the reset synchronizers of
mrt_top and are timed the same way, against rx_clk for rx_rst_n. Only the
raw resets of mrt_top are false paths, together with the core reset's way
into the reset synchronizers of the receive clocks. In the layout of
mrt_rst_sync its input rst_n_in is such a raw reset, so that unit has no
recovery or removal path. The data register of an
mrt_cdc_bus handshake and its request and acknowledge toggles must reach the
far side within one period, and the first stages of the other synchronizers
are not timed. mrt_sfb places its RAMs as macros. Setup and recovery are
checked at the slow corner, and hold and removal at the fast one. From the
clock tree on, recovery and removal count in the setup and hold figures and
have columns of their own.
The second column of syn/pnr_blocks.txt names the last step of
a unit: `route` goes through detailed routing and extraction, and `grt`
stops after placement, clock tree and global route, with parasitics
estimated from the global route. Units above about 60,000 cells stop at grt.
Any further fields of a line are flow settings of that unit alone (mrt_ftx and
mrt_rxln are placed at 30 % utilization and a density of 0.45, with one site
of padding, the timing repair of mrt_sfb aims at a setup margin of 30 ps,
and mrt_rst_sync, whose two flops leave detailed placement no room at the
default 40 %, is placed at 2 %). Each unit has its own work folder in build/pnr. `UNITS="mrt_sb mrt_trn"`
runs only the named units, and `PNR_CORES` (4 by default) sets the threads
of a run. make pnr ends with scripts/pnr_table.py, which prints the table
below from the flow's reports. After printing it fails on a negative setup,
hold, recovery or removal slack, a nonzero total negative slack, DRC
violations after detailed route, a unit left at global route, a module
placed in mrt_top or mrt_port that is in no unit, or a cell of mrt_top or
mrt_port themselves, which Yosys lists from the RTL with the hierarchy kept.
So make pnr of every unit fails while mrt_sfb stops at grt. A missing, cut or
unparsable report, a DRC report whose count differs from the router's own,
or a Yosys run that fails, fails it at once.

Every row below is make pnr of the present RTL with these settings. The
figures of a routed unit are after extraction, and those of mrt_sfb from
global route with parasitics estimated from it, as scripts/pnr_table.py
reads them from the flow's reports. The row of mrt_sfb comes from the
clock tree step on, with its margin of 30 ps, on the placement of a full
make pnr. The Detailed route column gives the passes of the detailed router
and its peak memory on a machine of 24 GB.

| Unit | Step reached | Cells | Area (um2) | Utilization | Worst setup WC (ps) | Total setup WC (ps) | Worst hold BC (ps) | Recovery WC (ps) | Removal BC (ps) | DRC | Detailed route |
|---|---|---|---|---|---|---|---|---|---|---|---|
| mrt_trn | routed | 10,176 | 1,372 | 40 % | +249 | 0 | +29 | +986 | +64 | 0 | 6 passes, 4.3 GB |
| mrt_rxeb | routed | 31,339 | 4,309 | 44 % | +135 (clk), +521 (rx_clk) | 0 | +28 (clk), +31 (rx_clk) | +970 | +39 | 0 | 4 passes, 10.6 GB |
| mrt_sb | routed | 3,237 | 463 | 43 % | +595 | 0 | +31 | +1,268 | +73 | 0 | 4 passes, 1.8 GB |
| mrt_txs | routed | 30,989 | 4,727 | 41 % | +40 | 0 | +36 | +1,148 | +66 | 0 | 7 passes, 10.2 GB |
| mrt_lpc | routed | 500 | 61 | 47 % | +1,102 | 0 | +38 | +1,319 | +63 | 0 | 3 passes, 1.6 GB |
| mrt_port_glue | routed | 773 | 69 | 61 % | +446 | 0 | +54 | +1,423 | +68 | 0 | 3 passes, 1.4 GB |
| mrt_rst_sync | routed | 12 | 1 | 3 % | +1,375 | 0 | +34 | no paths | no paths | 0 | 2 passes, 1.1 GB |
| mrt_rply | routed | 7,828 | 1,039 | 41 % | +340 | 0 | +48 | +1,268 | +71 | 0 | 3 passes, 3.4 GB |
| mrt_fdec | routed | 16,990 | 2,172 | 40 % | +963 | 0 | +25 | +1,236 | +69 | 0 | 5 passes, 6.0 GB |
| mrt_lrx | routed | 24,252 | 3,197 | 40 % | +178 | 0 | +32 | +1,088 | +78 | 0 | 7 passes, 8.8 GB |
| mrt_csr | routed | 29,213 | 3,674 | 43 % | +368 | 0 | +38 | +968 | +64 | 0 | 5 passes, 9.0 GB |
| mrt_ftx | routed | 24,156 | 3,391 | 32 % | +341 | 0 | +27 | +912 | +87 | 0 | 8 passes, 10.5 GB |
| mrt_rxln | routed | 58,128 | 7,867 | 34 % | +1,172 (clk), +191 (rx_clk) | 0 | +30 (clk), +1 (rx_clk) | +1,412 | +38 | 0 | 7 passes, 20.4 GB |
| mrt_sfb | global route | 68,004 (8 macros) | 25,656 | 43 % | +29 | 0 | +35 | +795 | +102 | not routed | none (Known issues, Detailed route of mrt_sfb) |

The worst setup path of mrt_trn runs from the input sb_trn_rx_msg through
the lane test capture to the output trn_lanes_capture, against the input
and output budgets.

Utilization counts the standard cells and macros without tap cells against
the core area. The worst setup path of most units starts or ends at a port,
so its slack mostly shows the input and output budgets.

`scripts/gate.sh sb` simulates an mrt_sb netlist in Icarus with the ASAP7
cell models, by default the routed one. Two units run back to back, started
from X, through reset and then eight messages per client in each direction.
Every control output must be known from the first edge after reset, and
every message must arrive in order at the same client on the other side.

The routed mrt_sb netlist (6_final.v) of the release RTL passes it. Apart
from mrt_sb, only mrt_top as a whole has a gate-level run (make gate, under
Synthesis).
