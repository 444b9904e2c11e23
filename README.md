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
  landing storage, per-stack queues, four reserved entries per stack, a shared
  pool with per-stack caps, cumulative credits and a bypass for an empty queue.
- Replay ring of 64 descriptors per port with its own pointers, go-back-N,
  NAK take-back of slots not yet on the wire.
- Transmit scheduler with deficit round robin over stacks, NOPs, skip sets,
  header rewrite and the CRC carried across by a linear update.
- Link training, retrain of one hop with state kept, link down after repeated
  retrains without progress, fresh or kept state agreed at training.
- Sideband at 112.5 Mb/s with CRC-8, acknowledgment, retry and resync after a
  reset of one end. Register access over APB4 and both sidebands, counters,
  error log and interrupt.
- Low-power idle of the whole retimer, coordinated across both ports, with
  wake from either neighbor or a register write.

doc/known_issues.rst lists missed targets, weaknesses and failing tests.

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

`scripts/run_tests.sh tb_fwd` runs one run list, and `RUNS="flow stall"` in the
environment narrows it to the named runs. `BUILD_DIR` sets the build folder and
`JOBS` the number of compiles and runs at once (all cores by default). The
builds and runs go to one make, so the runs of a build start as soon as it is
built, and the builds of the largest testbenches start first. `make lint` lints
the builds of rtl/builds.txt in parallel, `LINT_JOBS` at a time.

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
(`cp_` name) of doc/test_plan.rst and fails if one is absent or zero.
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
`make synth` (synthesis of mrt_top and timing at floorplan) and `make pnr`
(place and route, unit by unit, of the blocks in syn/pnr_blocks.txt, from
the one config and SDC).

Constant tables and test vectors are generated by `scripts/gen_tables.py` and
`scripts/gen_vectors.py` (Python with reedsolo 1.7.0) and committed.

## Measured results

Figures from the top-level testbench tb_fwd (mrt_top between two behavioral
link partners, near hop 12 and far hop 35 flit times), default build. Runs
named without `_long` are part of `make test`; the `_long` runs are
`make test-long`. Latency counts clk cycles from the receive word in which a
flit's first beat is complete on every lane to its first beat on x_tx_data.

| Target | Limit | Measured | Run |
|---|---|---|---|
| Forwarding latency, clean flit, zero skew, 4 of 4 slot phases | 24 | 20 to 24 | tb_fwd/latency_skew0 |
| Forwarding latency, clean flit, largest skew and bit offsets | 24 | 20 to 24 | tb_fwd/latency_skew_max |
| Forwarding latency, skip set met on receive or transmit | 28 | at most 24 | tb_fwd/latency_skew_max |
| Forwarding latency, flit with a corrected codeword | 36 | 29 to 33 | tb_fwd/fix_latency |
| Forwarding latency, flit waiting behind a corrected flit | 36 | 29 to 33 | tb_fwd/fix_latency |
| Payload share of transmit slots, 4 stacks, +200 ppm, 50,000 slots | 97 % | 100 % | tb_fwd/throughput_plus_long |
| Payload share of transmit slots, 4 stacks, -200 ppm, 50,000 slots | 97 % | 100 % | tb_fwd/throughput_minus_long |
| Bit error rate 1e-6 plus bursts, 100,000 flits: lost, duplicated, reordered | none | none | tb_fwd/errors_long |
| Replay after a NAK at the ports, 16 lanes (12 core cycles after acceptance) | 26 | 25 | tb_fwd/errors_long |
| Replay after a NAK at the ports, 8 lanes | 32 | 32 | tb_fwd/errors_width8 |
| Replay after a NAK at the ports, 8 lanes after a degrade in mid-traffic | 32 | 30 | tb_fwd/degrade8 |
| Payload share of transmit slots on hop B at 8 lanes after a degrade, 4,000 slots | none | 100 % | tb_fwd/degrade8 |
| Elastic buffer, +300 and -300 ppm, depths 8 and 16, skip intervals 256 to 3,333 | no overflow or underflow | held | tb_rxeb |
| Elastic buffer, +300 and -300 ppm, skip interval 4,096 (specified up to 219 ppm) | none | runs away at every depth (known issue) | tb_rxeb/d8_ppm*300_int4096, d16_ppm*300_int4096 |
| Elastic buffer, +300 and -300 ppm, depth 4 | no overflow or underflow | overflows | tb_rxeb (known issue) |
| Forwarding latency, clean flit, EB_DEPTH 16 | 24 | 20 to 24 | tb_fwd/latency_eb16 |

`make model` passes both protocol models (five configurations, each under a
minute). The transmit pipeline model gives a worst replay of 8 cycles at 16
lanes and 10 at 8 lanes from the NAK's acceptance. `make formal` proves the
mrt_lrx properties (depth 8) and the mrt_rply properties (depth 6) by
k-induction, each once with 8-bit and once with 3-bit sequence numbers, and
checks mrt_sfb (depth 12) and mrt_rxeb (depth 400, about 35 minutes per task)
as bounded proofs. With 3-bit sequence numbers (tasks seq3) the sequence
space wraps every 8 flits and a sender may have at most 3 flits
unacknowledged. There mrt_lrx commits only the flit E and always commits a
good flit E that has a credit, drops a flit 4 to 7 behind E as a duplicate
and NAKs one 1 to 3 ahead. mrt_rply, at RPLY_DEPTH 5, never lets more than 3
flits go unacknowledged and replays and frees its descriptors in push order.
The cover3 tasks reach a full window, a replay, a commit, a duplicate and a
gap across the wrap.

Both units also have an ACK progress bound. The mrt_lrx tasks ack8 and ack3
let the sfb stub write every kept flit within 5 cycles of its decision, the
copy time when no other copy waits, and prove that the ACK offered to mrt_txs
then names it within 6 cycles. The mrt_rply tasks seq8 and seq3 prove that
the last descriptor an ACK covers is freed at most RPLY_DEPTH + 1 cycles after
the ACK. The bound checkers repeat both in every unit and top-level run. The
known issues are listed in doc/known_issues.rst.

### Synthesis

`make synth` synthesizes mrt_top at default parameters with Yosys (slang
front end, module by module) for ASAP7, with the 16 store-and-forward RAMs
as fakeram7_64x256 macros, and times it at floorplan at the slow corner (WC)
with ideal clocks and no wire parasitics. The figures below are from the
design as it stood before the link-down drain and progress changes
described in the specification, which add a count per stack queue.

| Figure | Value |
|---|---|
| Cells | 868,931, of which 16 fakeram7_64x256 macros |
| Cell area | 134,830 um2, 25 % of it sequential |
| Worst setup slack of data paths, clk (2,222 ps) | +512 ps (mrt_trn active flag to an sfb queue head) |
| Worst setup slack of data paths, a_rx_clk and b_rx_clk | +1,053 ps and +992 ps |
| Reset recovery on the core reset net | -1,491 ps, unbuffered |

The recovery figure comes from the core reset net before any buffering,
which the flow inserts only at placement, so it is not a timing result of
the design. Synthesis takes about an hour and the floorplan step about 20
minutes on this machine.
