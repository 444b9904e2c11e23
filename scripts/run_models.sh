#!/usr/bin/env bash
# Model-check the hop protocol and transmit pipeline models with rumur, and the latter against the RTL
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${BUILD_DIR:-build/model}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "FAIL rumur not installed (apt-get install rumur)"; exit 1; }
command -v cc >/dev/null || { echo "FAIL no C compiler"; exit 1; }

hop=dv/model/mrt_hop.m
txpipe=dv/model/mrt_txpipe.m

# A run is its model file with some constants set. A constant that is not
# found fails the run set, so a renamed constant cannot quietly widen a run.
variant() {
  local name=$1 src=$2 pair key
  local edits=(-e '')
  shift 2
  for pair in "$@"; do
    key=${pair%%=*}
    if ! grep -q "^  $key: " "$src"; then
      echo "FAIL $name: constant $key not found in $src"
      exit 1
    fi
    edits+=(-e "s/^  $key: .*;/  $key: ${pair#*=};/")
  done
  sed "${edits[@]}" "$src" >"$out/$name.m"
}

variant txpipe "$txpipe"
variant txpipe_ct "$txpipe" CUT_THROUGH=1
variant hop_faults "$hop"
variant hop_reset "$hop" MAX_FAULTS=0 MAX_RESETS=1
variant hop_power "$hop" TAGS_BA=0 MAX_FAULTS=0 MAX_REQUESTS=1
variant hop_stacks "$hop" STACKS=2 TAGS_AB=0 TAGS_BA=0 MAX_FAULTS=0
variant hop_null "$hop" TAGS_BA=0 MAX_NULLS=1
variant hop_cut "$hop" TAGS_AB=2 TAGS_BA=0 TAGS=2 NEIGHBOR_BUFFER=2 MAX_NULLS=1 CUT_THROUGH=1
variant hop_cut_ba "$hop" CUT_THROUGH=2
variant hop_cut_reset "$hop" MAX_FAULTS=0 MAX_RESETS=1 CUT_THROUGH=3
variant hop_cut_power "$hop" TAGS_BA=0 MAX_FAULTS=0 MAX_REQUESTS=1 CUT_THROUGH=1

# MODELS picks runs by name, and MODEL_THREADS caps the checker threads (0 is every core)
models=${MODELS:-"txpipe txpipe_ct hop_faults hop_reset hop_power hop_stacks hop_null hop_cut hop_cut_ba
  hop_cut_reset hop_cut_power txpipe_trace"}
threads=${MODEL_THREADS:-0}

failed=0
passed=0
for name in $models; do
  [ "$name" = txpipe_trace ] && continue
  log="$out/$name.log"
  # deadlock detection is off: the final state has nothing left to do, and a
  # liveness property that all traffic is delivered takes its place
  if ! rumur --deadlock-detection off --threads "$threads" "$out/$name.m" --output "$out/$name.c" >"$log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $name (build, see $log)"
    failed=$((failed + 1))
    continue
  fi
  start=$(date +%s)
  timeout 300 "$out/$name" >"$log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q "No error found" "$log"; then
    echo "PASS $name ($(grep -o '[0-9]* states' "$log" | tail -1), ${took} s)"
    passed=$((passed + 1))
  else
    echo "FAIL $name (rc=$rc after ${took} s, see $log)"
    failed=$((failed + 1))
  fi
done
case " $models " in
*" txpipe_trace "*)
  # The transmit pipeline model must follow mrt_txs and mrt_rply cycle for cycle
  # on random traces: lanes, mrt_ftx ready phase, seed, skip interval, feedback
  # and arrival percentages, and cut-through.
  traces="16 1 1 11 10 40 0
16 1 2 20 25 70 0
8 1 1 11 10 40 0
8 1 2 20 25 70 0
8 0 1 11 10 40 0
8 0 2 20 25 70 0
16 1 1 11 50 15 1
16 1 2 20 70 8 1
8 1 1 11 50 15 1
8 1 2 20 70 8 1
8 0 1 11 50 15 1
8 0 2 20 70 8 1
16 1 3 11 50 15 1"
  trace_out="$out/txpipe_trace"
  log="$trace_out/build.log"
  mkdir -p "$trace_out"
  start=$(date +%s)
  if ! command -v verilator >/dev/null ||
    ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
      --top-module tb_txpipe_trace rtl/mrt_txs_drr.v rtl/mrt_txs.v rtl/mrt_rply.v \
      dv/model/tb_txpipe_trace.sv --Mdir "$trace_out/obj" -o sim -j 3 >"$log" 2>&1; then
    echo "FAIL txpipe_trace (no verilator or build failed, see $log)"
    failed=$((failed + 1))
  else
    followed=0
    count=0
    missed=""
    while read -r lanes ready seed interval feedback arrive ct; do
      count=$((count + 1))
      dir="$trace_out/$count"
      mkdir -p "$dir"
      log="$dir/check.log"
      (cd "$dir" && timeout 300 ../obj/sim +lanes="$lanes" +ready_odd="$ready" +seed="$seed" \
        +cycles=3000 +skip_interval="$interval" +feedback_pct="$feedback" \
        +arrive_pct="$arrive" +ct="$ct" >sim.log 2>&1) &&
        grep -q "^PASS" "$dir/sim.log" &&
        python3 dv/model/replay_trace.py dv/model/mrt_txpipe.m "$dir/trace.txt" "$dir/check.m" \
          --lanes "$lanes" --ready-odd "$ready" --cut-through "$ct" >"$log" 2>&1 &&
        rumur --deadlock-detection off --threads "$threads" "$dir/check.m" --output "$dir/check.c" >>"$log" 2>&1 &&
        cc -O1 -mcx16 -o "$dir/check" "$dir/check.c" -lpthread >>"$log" 2>&1 &&
        timeout 300 "$dir/check" >"$log" 2>&1 &&
        grep -q "No error found" "$log" &&
        followed=$((followed + 1)) ||
        missed="$missed $count"
    done <<<"$traces"
    took=$(($(date +%s) - start))
    settle_naks=$(cat "$trace_out"/*/sim.log | sed -n 's/.* \([0-9]*\) NAKs in the cycle that loads beat 3$/\1/p' |
      awk '{ sum += $1 } END { print sum + 0 }')
    if [ $followed -eq $count ]; then
      echo "PASS txpipe_trace ($count traces of 3000 cycles, $settle_naks NAKs in the cycle that loads beat 3 of a cut-through flit, ${took} s)"
      passed=$((passed + 1))
    else
      echo "FAIL txpipe_trace ($followed of $count traces followed, ${took} s, see $trace_out/*/check.log)"
      for number in $missed; do
        reason=$(grep "^model/txpipe_trace/$number " dv/tests/known_failing.txt | cut -d' ' -f2-)
        echo "  trace $number not followed${reason:+, known failing: $reason}"
      done
      failed=$((failed + 1))
    fi
  fi
  ;;
esac

echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
