#!/usr/bin/env bash
# Model-check the hop protocol and transmit pipeline models with rumur
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${BUILD_DIR:-build/model}
mkdir -p "$out"
command -v rumur >/dev/null || { echo "FAIL rumur not installed (apt-get install rumur)"; exit 1; }
command -v cc >/dev/null || { echo "FAIL no C compiler"; exit 1; }

hop=dv/model/mrt_hop.m
cp dv/model/mrt_txpipe.m "$out/txpipe.m"
cp "$hop" "$out/hop_faults.m"
sed -e 's/^  MAX_FAULTS: 1;/  MAX_FAULTS: 0;/' -e 's/^  MAX_RESETS: 0;/  MAX_RESETS: 1;/' "$hop" >"$out/hop_reset.m"
sed -e 's/^  TAGS_BA: 1;/  TAGS_BA: 0;/' -e 's/^  MAX_FAULTS: 1;/  MAX_FAULTS: 0;/' \
  -e 's/^  MAX_REQUESTS: 0;/  MAX_REQUESTS: 1;/' "$hop" >"$out/hop_power.m"
sed -e 's/^  STACKS: 1;/  STACKS: 2;/' -e 's/^  TAGS_AB: 1;/  TAGS_AB: 0;/' -e 's/^  TAGS_BA: 1;/  TAGS_BA: 0;/' \
  -e 's/^  MAX_FAULTS: 1;/  MAX_FAULTS: 0;/' "$hop" >"$out/hop_stacks.m"

# every variant must differ from the file it came from, or a constant was renamed
for variant in hop_reset hop_power hop_stacks; do
  if cmp -s "$hop" "$out/$variant.m"; then
    echo "FAIL $variant: constants not found in $hop"
    exit 1
  fi
done

failed=0
passed=0
for name in txpipe hop_faults hop_reset hop_power hop_stacks; do
  log="$out/$name.log"
  # deadlock detection is off: the final state has nothing left to do, and a
  # liveness property that all traffic is delivered takes its place
  if ! rumur --deadlock-detection off "$out/$name.m" --output "$out/$name.c" >"$log" 2>&1 ||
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
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
