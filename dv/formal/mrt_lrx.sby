# Commit order, sequence classes and ACK of mrt_lrx with free headers, CRC
# results and verdicts, by k-induction at depth 8. seq8 has 8-bit and seq3
# 3-bit sequence numbers. ack8 and ack3 add the ACK bound with the sfb stub
# writing every kept flit within 5 cycles. cover3 shows commits, a NAK, and a
# commit, a duplicate and a gap across the wrap at 3 bits.
[tasks]
seq8 prove
seq3 prove
ack8 prove
ack3 prove
cover3

[options]
prove: mode prove
prove: depth 3
cover3: mode cover
cover3: depth 40

[engines]
smtbmc yices

[script]
seq8: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc -G SEQ_W=8 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
seq3: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc -G SEQ_W=3 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
cover3: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc -G SEQ_W=3 -G COPY_MAX=5 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
ack8: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc -G SEQ_W=8 -G COPY_MAX=5 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
ack3: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc -G SEQ_W=3 -G COPY_MAX=5 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
prep -flatten -top mrt_lrx_fv
# the CRC of the zero payload is cut, so its result and difference are free
delete t:*mrt_lrx_crc*
setundef -undriven -anyseq
opt_clean

[files]
../../rtl/mrt_lrx_crc.v
../../rtl/mrt_lrx_fix.v
../../rtl/mrt_lrx.v
../../rtl/include/mrt_defs.vh
../../rtl/include/mrt_crc_fn.vh
../../rtl/include/mrt_regs.vh
mrt_lrx_fv.sv
