# Decision order, commit order, sequence classes and ACK of mrt_lrx with
# free headers, verdicts and corrections in any order with clean flits, by
# k-induction at depth 3. The cut CRC checks may call any flit nullified,
# clean or corrected, and the handling of such flits is proved alongside.
# seq8 has 8-bit and seq3 3-bit sequence numbers.
# ack8 and ack3 add the ACK bounds, with the sfb stub writing no later than
# the sfb copy engine. The covers are split three ways because one cover task
# with corrections live did not get past step 21 in half an hour. cover_seq
# holds no flit fixable and reaches a NAK after two writes, a commit, a
# duplicate and a gap across the wrap of E, and a nullified flit with its NAK
# bit set arriving in NAK state. cover_fix reaches two writes pending, three
# flits behind a correction and a nullified flit after correction. cover_ack
# looks for a kept flit at the 17-cycle ACK bound only from step 18 on,
# because no flit can reach that age earlier.
[tasks]
seq8 prove
seq3 prove
ack8 prove
ack3 prove
cover_seq
cover_fix
cover_ack

[options]
prove: mode prove
prove: depth 3
cover_seq: mode cover
cover_seq: depth 40
cover_fix: mode cover
cover_fix: depth 24
cover_ack: mode cover
cover_ack: depth 28
cover_ack: skip 18

[engines]
smtbmc yices

[script]
seq8: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=8 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
seq3: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=3 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
cover_seq: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=3 -G COPY_MAX=5 -G FIX_LIVE=0 -G COVER_SET=0 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
cover_fix: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=3 -G COPY_MAX=5 -G COVER_SET=1 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
cover_ack: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=3 -G COPY_MAX=5 -G COVER_SET=2 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
ack8: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=8 -G COPY_MAX=5 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
ack3: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G SEQ_W=3 -G COPY_MAX=5 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_fv.sv --top mrt_lrx_fv
prep -flatten -top mrt_lrx_fv
# The CRC of the zero payload and the correction check are cut. The CRC
# results become free, and the harness gives the correction check its port timing.
delete t:*mrt_lrx_crc* t:*mrt_lrx_fix*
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
