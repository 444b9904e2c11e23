# Mutant row M037 shown equivalent to mrt_lrx by IC3, every input free after a reset.
[tasks]
ns4
ns1

[options]
mode prove

[engines]
abc pdr

[script]
ns4: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_m037_fv.sv --top mrt_lrx_m037_fv
ns1: read_slang -DFORMAL -I . --blackboxed-module mrt_lrx_crc --blackboxed-module mrt_lrx_fix -G NUM_STACKS=1 -G SEQ_W=3 mrt_lrx_crc.v mrt_lrx_fix.v mrt_lrx.v mrt_lrx_m037_fv.sv --top mrt_lrx_m037_fv
prep -flatten -top mrt_lrx_m037_fv
# The CRC and correction checks are cut and their results become free, which
# only adds behaviours and saves about two minutes of synthesis per task.
delete t:*mrt_lrx_crc* t:*mrt_lrx_fix*
async2sync
setundef -undriven -anyseq
opt -fast
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/mrt_lrx_crc.v
../../rtl/mrt_lrx_fix.v
../../rtl/mrt_lrx.v
../../rtl/include/mrt_defs.vh
../../rtl/include/mrt_regs.vh
../../rtl/include/mrt_crc_fn.vh
mrt_lrx_m037_fv.sv
