# Replay ring mrt_rply against the harness model, by k-induction at depth 6.
# seq8 has 8-bit sequence numbers and RPLY_DEPTH 3 (not a power of two).
# seq3 has 3-bit sequence numbers and RPLY_DEPTH 5, so the limit of 3
# unacknowledged flits comes from the sequence width and not from the ring.
# Both check that the last descriptor an ACK covers is freed at most
# RPLY_DEPTH + 1 cycles after it. cover3 shows a full window and a replay
# across the wrap, and a last free RPLY_DEPTH - 1 cycles after its ACK, at 3 bits.
[tasks]
seq8
seq3 width3
cover3 width3

[options]
seq8: mode prove
seq8: depth 6
seq3: mode prove
seq3: depth 6
cover3: mode cover
cover3: depth 30

[engines]
smtbmc yices

[script]
seq8: read_slang -DFORMAL -I . -G RPLY_DEPTH=3 -G SFB_DEPTH=4 -G SEQ_W=8 mrt_rply.v mrt_rply_fv.sv --top mrt_rply_fv
width3: read_slang -DFORMAL -I . -G RPLY_DEPTH=5 -G SFB_DEPTH=8 -G SEQ_W=3 mrt_rply.v mrt_rply_fv.sv --top mrt_rply_fv
prep -top mrt_rply_fv

[files]
../../rtl/mrt_rply.v
../../rtl/include/mrt_defs.vh
mrt_rply_fv.sv
