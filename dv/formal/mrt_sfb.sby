# Credit conservation, entry accounting and per-stack order of mrt_sfb at SFB_DEPTH 16, NUM_STACKS 2,
# bounded at depth 12. An unbounded pdr run did not decide within 7 minutes, so it is not run.
[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I . --blackboxed-module mrt_ram_sp mrt_ram_sp.v mrt_sfb_land.v mrt_sfb_queue.v mrt_sfb_credit.v mrt_sfb.v mrt_sfb_fv.sv --top mrt_sfb_fv
prep -flatten -top mrt_sfb_fv
# the RAM holds data only, so its read data is left free
delete t:*mrt_ram_sp*
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/mrt_ram_sp.v
../../rtl/mrt_sfb_land.v
../../rtl/mrt_sfb_queue.v
../../rtl/mrt_sfb_credit.v
../../rtl/mrt_sfb.v
../../rtl/include/mrt_defs.vh
mrt_sfb_fv.sv
