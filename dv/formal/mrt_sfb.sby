# Entry accounting, credit conservation and per-stack order of mrt_sfb at
# SFB_DEPTH 16 and NUM_STACKS 2. prove is a k-induction over the shadow
# of the free list and the stack queues, cover reaches a full buffer, a stack
# at its reserve and cap with the pool exhausted, and a flush drain.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I . --blackboxed-module mrt_ram_sp mrt_ram_sp.v mrt_sfb_land.v mrt_sfb_queue.v mrt_sfb_credit.v mrt_sfb.v mrt_sfb_fv.sv --top mrt_sfb_fv
prep -flatten -top mrt_sfb_fv
# the RAM holds data only, so its read data is left free
delete t:*mrt_ram_sp*
setundef -undriven -anyseq
# the shadow and the entry tables are small, so they become flops
memory_map
opt -fast

[files]
../../rtl/mrt_ram_sp.v
../../rtl/mrt_sfb_land.v
../../rtl/mrt_sfb_queue.v
../../rtl/mrt_sfb_credit.v
../../rtl/mrt_sfb.v
../../rtl/include/mrt_defs.vh
mrt_sfb_fv.sv
