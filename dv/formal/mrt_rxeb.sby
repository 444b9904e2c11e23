# Bounded proof of the mrt_rxeb watermark and skip logic at EB_DEPTH 8, depth 400.
# 400 formal steps are 200 core cycles, which hold the start wait, fifteen skip
# intervals and fourteen half-cycle slips at 16 lanes (half as many at 8 lanes).
# Each of full and half takes about 30 minutes. An unbounded abc pdr run did not
# decide within 20 minutes, so it is not run.
[tasks]
full
half
cover

[options]
full: mode bmc
full: depth 400
half: mode bmc
half: depth 400
cover: mode cover
cover: depth 160
multiclock on

[engines]
full: abc bmc3
half: abc bmc3
cover: smtbmc yices

[script]
full: read_slang -I . -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
half: read_slang -I . -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
cover: read_slang -I . -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
prep -flatten -top mrt_rxeb_fv
# the harness clock generator steps on the global formal clock
formalff -clk2ff w:fclk %co:+[CLK] w:fclk %d
# keep only the beat bits the harness checks
memory_map
opt -fast
splitcells
opt_clean

[files]
../../rtl/mrt_sync.v
../../rtl/mrt_rst_sync.v
../../rtl/mrt_rxeb.v
../../rtl/include/mrt_defs.vh
mrt_rxeb_fv.sv
