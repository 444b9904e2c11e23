# mrt_sfb at SFB_DEPTH 10 and NUM_STACKS 2 (a pool of 2), bounded results only.
# bmc and cover land no beats, so a flit can be kept in every cycle: entry
# accounting, credit conservation, per-stack order and the flush drain to
# depth 14. ct and ct_cover land beats in flit order, so every decision waits
# for its four beats, and run the cut-through hold, rejoin and stream and the
# read window, ct to depth 20 (about five flits, the landing ring never wraps).
# ct_order checks that a rejoin never passes an earlier flit of its stack, to
# depth 14. A k-induction over the shadow invariants did not decide within 40
# minutes, so none is run.
[tasks]
bmc plain
cover plain
ct live
ct_cover live
ct_order

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16
ct: mode bmc
ct: depth 20
ct_cover: mode cover
ct_cover: depth 16
ct_order: mode bmc
ct_order: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices
ct: abc bmc3
ct_cover: smtbmc yices
ct_order: abc bmc3

[script]
plain: read_slang -DFORMAL -I . --blackboxed-module mrt_ram_sp mrt_ram_sp.v mrt_clkgate.v mrt_sfb_land.v mrt_sfb_queue.v mrt_sfb_credit.v mrt_sfb.v mrt_sfb_fv.sv -G SFB_DEPTH=10 --top mrt_sfb_fv
live: read_slang -DFORMAL -DLANDING -I . --blackboxed-module mrt_ram_sp mrt_ram_sp.v mrt_clkgate.v mrt_sfb_land.v mrt_sfb_queue.v mrt_sfb_credit.v mrt_sfb.v mrt_sfb_fv.sv -G SFB_DEPTH=10 --top mrt_sfb_fv
ct_order: read_slang -DFORMAL -DLANDING -DCT_ORDER -I . --blackboxed-module mrt_ram_sp mrt_ram_sp.v mrt_clkgate.v mrt_sfb_land.v mrt_sfb_queue.v mrt_sfb_credit.v mrt_sfb.v mrt_sfb_fv.sv -G SFB_DEPTH=10 --top mrt_sfb_fv
prep -flatten -top mrt_sfb_fv
# RAM, landing rows and landing read word hold data only, so they are left free
delete t:*mrt_ram_sp*
cutpoint w:*sfb_row_data w:*sfb_land_rd_word
setundef -undriven -anyseq
# the shadow and the entry tables are small, so they become flops
memory_map
opt -fast

[files]
../../rtl/mrt_ram_sp.v
../../rtl/mrt_clkgate.v
../../rtl/mrt_sfb_land.v
../../rtl/mrt_sfb_queue.v
../../rtl/mrt_sfb_credit.v
../../rtl/mrt_sfb.v
../../rtl/include/mrt_defs.vh
mrt_sfb_fv.sv
