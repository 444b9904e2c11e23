#!/bin/bash
# Gate-level run of an mrt_sb netlist in Icarus: two units back to back, from X
# through reset, then eight messages per client each way.
# usage: scripts/gate_sb.sh [netlist], by default the routed one of make pnr
set -o pipefail

netlist=${1:-build/pnr/mrt_sb/results/asap7/mrt_sb/base/6_final.v}
out=${GATE_DIR:-build/gate}
fail() { echo "FAIL gate mrt_sb: $*"; exit 1; }

[ -n "$FLOW_HOME" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[ -f "$netlist" ] || fail "no netlist $netlist"
command -v iverilog >/dev/null || fail "iverilog not found"
mkdir -p "$out"

# The timing checks of the cell models are not supported by Icarus and only
# draw warnings, so they are left out of the compile output.
rm -f "$out/gate_sb.vvp"
iverilog -g2005 -o "$out/gate_sb.vvp" syn/gate_sb_tb.v "$netlist" "$cells"/*RVT*.v "$cells/empty.v" \
  >"$out/gate_sb_compile.log" 2>&1
status=$?
grep -v "sorry: ifnone with an edge-sensitive path" "$out/gate_sb_compile.log"
[ $status -eq 0 ] && [ -f "$out/gate_sb.vvp" ] || fail "compile"

vvp -n "$out/gate_sb.vvp" | tee "$out/gate_sb.log" || fail "simulation"
grep -q "^PASS" "$out/gate_sb.log" || fail "see $out/gate_sb.log"
