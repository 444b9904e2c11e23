# Replay ring mrt_rply at RPLY_DEPTH 3 (not a power of two) and 2-bit entries, against the harness model,
# bounded at depth 16. An unbounded pdr run had not decided after 30 minutes, so it is not run.
[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I . -G RPLY_DEPTH=3 -G SFB_DEPTH=4 mrt_rply.v mrt_rply_fv.sv --top mrt_rply_fv
prep -top mrt_rply_fv

[files]
../../rtl/mrt_rply.v
../../rtl/include/mrt_defs.vh
mrt_rply_fv.sv
