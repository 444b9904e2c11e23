#!/usr/bin/env bash
# Build and run every testbench run list in dv/tests (or those named on the command line)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${BUILD_DIR:-build/tests}
jobs=${JOBS:-$(nproc)}
known=dv/tests/known_failing.txt
mkdir -p "$out/logs"

if [ $# -gt 0 ]; then
  lists=""
  for name in "$@"; do lists="$lists dv/tests/$name.runs"; done
else
  lists=$(ls dv/tests/*.runs 2>/dev/null)
fi
if [ -z "$lists" ]; then
  echo "FAIL no run lists found"
  exit 1
fi

# one line per run: tb|run|build key|build options|plusargs
: >"$out/runs.txt"
skipped=0
for list in $lists; do
  if [ ! -f "$list" ]; then
    echo "FAIL missing run list $list"
    exit 1
  fi
  tb=$(basename "$list" .runs)
  while IFS= read -r line || [ -n "$line" ]; do
    case "$line" in '' | '#'*) continue ;; esac
    name=${line%% *}
    case "$name" in *_long) [ "${LONG:-0}" = 1 ] || { skipped=$((skipped + 1)); continue; } ;; esac
    # RUNS="name ..." picks runs by name
    if [ -n "${RUNS:-}" ]; then
      case " $RUNS " in *" $name "*) ;; *) continue ;; esac
    fi
    rest=${line#"$name"}
    opts=${rest%%--*}
    plus=""
    case "$rest" in *--*) plus=${rest#*--} ;; esac
    key="$tb.$(echo "$opts" | tr -s ' ' | md5sum | cut -c1-8)"
    echo "$tb|$name|$key|$opts|$plus" >>"$out/runs.txt"
  done <"$list"
done

# compile each distinct build once
build_one() {
  IFS='|' read -r tb key opts <<<"$1"
  dir="$out/$key"
  mkdir -p "$dir"
  # The top-level testbenches inline every test task into one coroutine, and gcc
  # takes over 20 minutes to optimize that file, so any generated file over 8 MB
  # is compiled without optimization first. The rest keeps the default flags.
  # shellcheck disable=SC2086
  if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module "$tb" \
    -f "dv/tb/$tb.f" $opts --Mdir "$dir" -o sim >"$dir/build.log" 2>&1 &&
    big_objects=$(find "$dir" -name '*.cpp' -size +8M -printf '%f\n' | sed 's/\.cpp$/.o/') &&
    { [ -z "$big_objects" ] ||
      { make -s -C "$dir" -f "V$tb.mk" -j 2 $big_objects OPT_FAST=-O0 VK_PCH_I_FAST= \
        >>"$dir/build.log" 2>&1 && rm -f "$dir"/*.gch; }; } &&
    make -s -C "$dir" -f "V$tb.mk" -j 2 $(for object in $big_objects; do echo "-o $object"; done) sim \
      >>"$dir/build.log" 2>&1; then
    echo "built $key"
  else
    echo "BUILD FAILED $key (see $dir/build.log)"
  fi
}

export -f build_one
export out
cut -d'|' -f1,3,4 "$out/runs.txt" | sort -u | xargs -P "$jobs" -I{} bash -c 'build_one "$@"' _ {}

run_one() {
  IFS='|' read -r tb name key opts plus <<<"$1"
  log="$out/logs/$tb.$name.log"
  if [ ! -x "$out/$key/sim" ]; then
    echo "FAIL $tb/$name (no build)" >"$log"
    echo "FAIL $tb/$name no build"
    return
  fi
  # shellcheck disable=SC2086
  timeout "${RUN_TIMEOUT:-900}" "$out/$key/sim" +verilator+rand+reset+2 $plus >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q -e '^FAIL' -e '%Error' "$log"; then
    echo "PASS $tb/$name"
  else
    echo "FAIL $tb/$name rc=$rc"
  fi
}
export -f run_one
xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} <"$out/runs.txt" | sort >"$out/results.txt"

passed=0
failed=0
xfailed=0
while read -r verdict run _; do
  listed=0
  if [ -f "$known" ] && grep -q "^$run " "$known"; then listed=1; fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS  $run"
    [ $listed -eq 1 ] && echo "      $run passes but is listed in $known"
  elif [ $listed -eq 1 ]; then
    xfailed=$((xfailed + 1))
    echo "KNOWN $run (listed in $known)"
  else
    failed=$((failed + 1))
    echo "FAIL  $run (log: $out/logs/${run%%/*}.${run#*/}.log)"
  fi
done <"$out/results.txt"

echo "known failing, listed in doc/known_issues.rst: $xfailed"
echo "skipped: long runs (*_long), run with LONG=1 or make test-long"
echo "$passed passed, $failed failed, $skipped skipped"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
