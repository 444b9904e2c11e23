# Replay ring mrt_rply at RPLY_DEPTH 3 (not a power of two) and 2-bit entries, against the harness model.
# prove is a k-induction at depth 6, closed by the ring invariants at the end of the harness.
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I . -G RPLY_DEPTH=3 -G SFB_DEPTH=4 mrt_rply.v mrt_rply_fv.sv --top mrt_rply_fv
prep -top mrt_rply_fv

[files]
../../rtl/mrt_rply.v
../../rtl/include/mrt_defs.vh
mrt_rply_fv.sv
