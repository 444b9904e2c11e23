# Mutant row M046 shown equivalent to mrt_txs by IC3, every input free after a reset.
[tasks]
ns4
ns1

[options]
mode prove

[engines]
abc pdr

[script]
ns4: read_slang -DFORMAL -I . mrt_txs_drr.v mrt_txs.v mrt_txs_m046_fv.sv --top mrt_txs_m046_fv
ns1: read_slang -DFORMAL -I . -G NUM_STACKS=1 -G SFB_DEPTH=16 mrt_txs_drr.v mrt_txs.v mrt_txs_m046_fv.sv --top mrt_txs_m046_fv
prep -flatten -top mrt_txs_m046_fv
async2sync
setundef -undriven -anyseq
opt -fast
# out-of-range stack selects at one stack are x until mapped, and become free here
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/mrt_txs.v
../../rtl/mrt_txs_drr.v
../../rtl/include/mrt_defs.vh
../../rtl/include/mrt_regs.vh
../../rtl/include/mrt_crc_tab.vh
../../rtl/include/mrt_crc_fn.vh
mrt_txs_m046_fv.sv
