# Bounded proof of the mrt_rxeb lap checks, watermarks and skip logic, depth 120
# at EB_DEPTH 4 and 8, both widths, with a skip every 9 beats and half a beat of drift
[tasks]
d4_full
d4_half
d8_full
d8_half
cover

[options]
~cover: mode bmc
~cover: depth 120
cover: mode cover
cover: depth 80
multiclock on

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
d4_full: read_slang -I . -G EB_DEPTH=4 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_half: read_slang -I . -G EB_DEPTH=4 -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d8_full: read_slang -I . -G EB_DEPTH=8 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d8_half: read_slang -I . -G EB_DEPTH=8 -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
cover: read_slang -I . -G EB_DEPTH=4 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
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
