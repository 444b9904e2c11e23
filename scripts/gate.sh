#!/bin/bash
# Gate-level runs of a netlist with the ASAP7 cell models
# usage: scripts/gate.sh top [netlist], by default the synthesized one of make synth
#        scripts/gate.sh sb [netlist], by default the routed one of make pnr
set -o pipefail

unit=${1:-top}
case $unit in
  top)
    netlist=${2:-build/syn/results/asap7/mrt_top/base/1_2_yosys.v}
    tools="iverilog vvp yosys verilator"
    ;;
  sb)
    netlist=${2:-build/pnr/mrt_sb/results/asap7/mrt_sb/base/6_final.v}
    tools="iverilog vvp"
    ;;
  *)
    echo "usage: scripts/gate.sh top|sb [netlist]"
    exit 1
    ;;
esac
out=${GATE_DIR:-build/gate}
fail() { echo "FAIL gate $unit: $*"; exit 1; }

[ -n "$FLOW_HOME" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
liberty=$FLOW_HOME/platforms/asap7/lib/NLDM
models=("$cells"/*RVT*.v "$cells/empty.v" dv/models/fakeram7_64x256.v)
[ -f "$netlist" ] || fail "no netlist $netlist"
for tool in $tools; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
mkdir -p "$out"

# From X in Icarus, in the background while Verilator builds. Icarus does
# not support some timing checks of the cell models and only warns, so those
# warnings are left out of the compile log.
echo "gate $unit: Icarus from X, $netlist"
rm -f "$out/gate_$unit.vvp" "$out/gate_$unit.log"
{
  iverilog -g2005 -s "mrt_gate_${unit}_tb" -o "$out/gate_$unit.vvp" "syn/gate_${unit}_tb.v" \
    "$netlist" "${models[@]}" 2>&1 | { grep -v "sorry: ifnone with an edge-sensitive path" || true; } &&
    vvp -n "$out/gate_$unit.vvp"
} >"$out/gate_$unit.log" 2>&1 &
icarus=$!
check_icarus() {
  wait $icarus
  cat "$out/gate_$unit.log"
  grep -q "^PASS" "$out/gate_$unit.log" || fail "Icarus from X, see $out/gate_$unit.log"
}
[ "$unit" = top ] || { check_icarus; exit 0; }

# Verilator takes the cell models as they are, but builds a netlist of this
# size too slowly. Yosys therefore replaces every cell by its Liberty function
# first, inside the units that synthesis kept. The clock gate has no Liberty
# function and keeps its cell model.
linkup() {
  echo "gate top: cells mapped to their Liberty functions"
  yosys -q -l "$out/mapping.log" -p "
    read_liberty -lib $liberty/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib $liberty/fakeram7_64x256.lib
    read_liberty -overwrite -ignore_miss_func $(echo "$liberty"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_TT_*.lib*)
    read_verilog $netlist
    hierarchy -check -top mrt_top
    flatten
    hierarchy -top mrt_top
    opt_expr
    opt_merge
    opt_clean -purge
    check -assert
    write_verilog -noattr $out/mrt_top_functions.v" >/dev/null || {
    echo "FAIL gate top: mapping, see $out/mapping.log"
    return 1
  }

  # tb_top linkup with the netlist in place of the RTL, its checkers and the
  # synchronizer model. The netlist takes no parameters, so the testbench's
  # overrides are dropped, and tb_top checks PARAM against its own values.
  echo "gate top: tb_top linkup in Verilator"
  grep -v -e '^rtl/' -e '^dv/chk/' -e '^dv/models/' dv/tb/tb_top.f >"$out/tb_top_gate.f"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
    --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_top \
    -f "$out/tb_top_gate.f" "$out/mrt_top_functions.v" "${models[@]}" --Mdir "$out/tb_top" -o sim \
    --build-jobs "${JOBS:-3}" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" >"$out/tb_top_build.log" 2>&1 || {
    echo "FAIL gate top: Verilator build, see $out/tb_top_build.log"
    return 1
  }
  seed=$(printf '%s' tb_top/linkup | cksum | awk '{ print $1 % 2147483646 + 1 }')
  "$out/tb_top/sim" +verilator+rand+reset+2 +verilator+seed+$seed +seed=1 +test=linkup \
    ${FLITS:+"+flits=$FLITS"} | tee "$out/tb_top_linkup.log"
  grep -q "^PASS" "$out/tb_top_linkup.log" && ! grep -q -e "^FAIL" -e "%Error" "$out/tb_top_linkup.log" || {
    echo "FAIL gate top: tb_top linkup, see $out/tb_top_linkup.log"
    return 1
  }
}

linkup
status=$?
check_icarus
exit $status
