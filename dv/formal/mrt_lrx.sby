# Commit order and ACK of mrt_lrx with free headers, CRC results and verdicts.
# prove is a k-induction at depth 8 (it closes from depth 6), cover shows the
# commit and NAK cases are reachable.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I . mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
prep -flatten -top mrt_lrx_fv

[files]
../../rtl/mrt_lrx_crc.v
../../rtl/mrt_lrx_fix.v
../../rtl/mrt_lrx.v
../../rtl/include/mrt_defs.vh
../../rtl/include/mrt_crc_fn.vh
../../rtl/include/mrt_regs.vh
mrt_lrx_fv.sv
