# Entry accounting, credit conservation and per-stack order of mrt_sfb at
# SFB_DEPTH 10 and NUM_STACKS 2 (a pool of 2), bounded at depth 14. cover
# reaches a full buffer, a stack at its reserve and cap with the pool
# exhausted, and a flush drain within that depth. The harness asserts the
# shadow invariants of the free list and the stack queues as well, but a
# k-induction over them did not decide within 40 minutes, so it is not run.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -I . --blackboxed-module mrt_ram_sp mrt_ram_sp.v mrt_clkgate.v mrt_sfb_land.v mrt_sfb_queue.v mrt_sfb_credit.v mrt_sfb.v mrt_sfb_fv.sv -G SFB_DEPTH=10 --top mrt_sfb_fv
prep -flatten -top mrt_sfb_fv
# the RAM holds data only, so its read data is left free
delete t:*mrt_ram_sp*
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
