# Bounded proof of the mrt_rxeb read window, skip decisions and beat order at
# EB_DEPTH 4 and 8, 16 lanes (full) and 8 lanes (half), depth 80 each.
# A formal step is half a clock period, so 80 steps are 40 core cycles. The
# harness sends a skip set at least every 9 beats and lets the clocks slip by
# half a period at most every 9 cycles, which is half a beat per skip
# interval at both rates. The cover tasks reach a deletion, an insertion and
# both edges of the band. The eight tasks take about 12 minutes of CPU together.
#
# The pause tasks (PAUSE=1, EB_DEPTH 4 only) let reading stop and start and
# the writer stop for 12 cycles or more while reading is stopped, without
# slips. They add the catch-up check and the writer run of every delivered
# beat, and their covers reach a read after a wake that followed a drop,
# with reading resumed before and after the first new write.
[tasks]
d4_full bmc
d4_half bmc
d8_full bmc
d8_half bmc
d4_full_cover cover
d4_half_cover cover
d8_full_cover cover
d8_half_cover cover
d4_full_pause bmc
d4_half_pause bmc
d4_full_pause_cover cover
d4_half_pause_cover cover

[options]
bmc: mode bmc
bmc: depth 80
cover: mode cover
cover: depth 80
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
d4_full: read_slang -I . -G EB_DEPTH=4 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_half: read_slang -I . -G EB_DEPTH=4 -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d8_full: read_slang -I . -G EB_DEPTH=8 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d8_half: read_slang -I . -G EB_DEPTH=8 -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_full_cover: read_slang -I . -G EB_DEPTH=4 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_half_cover: read_slang -I . -G EB_DEPTH=4 -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d8_full_cover: read_slang -I . -G EB_DEPTH=8 -G HALF=0 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d8_half_cover: read_slang -I . -G EB_DEPTH=8 -G HALF=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_full_pause: read_slang -I . -G EB_DEPTH=4 -G HALF=0 -G PAUSE=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_half_pause: read_slang -I . -G EB_DEPTH=4 -G HALF=1 -G PAUSE=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_full_pause_cover: read_slang -I . -G EB_DEPTH=4 -G HALF=0 -G PAUSE=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
d4_half_pause_cover: read_slang -I . -G EB_DEPTH=4 -G HALF=1 -G PAUSE=1 mrt_sync.v mrt_rst_sync.v mrt_rxeb.v mrt_rxeb_fv.sv --top mrt_rxeb_fv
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
