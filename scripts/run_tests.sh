#!/usr/bin/env bash
# Build and run every testbench run list in dv/tests (or those named on the command line)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${BUILD_DIR:-build/tests}
jobs=${JOBS:-$(nproc)}
known=dv/tests/known_failing.txt
coverage=${COVERAGE:-0}
mkdir -p "$out/logs"

# Line, branch and cover-property points of the shipped RTL only. The testbench and the
# checkers carry no line points, but the checkers keep their cover properties.
coverage_opts=""
if [ "$coverage" = 1 ]; then
  rm -rf "$out/coverage"
  mkdir -p "$out/coverage"
  printf '`verilator_config\ncoverage_off -file "dv/*"\n' >"$out/coverage.vlt"
  coverage_opts="--coverage-line --coverage-user $out/coverage.vlt"
fi

# Verilator inlines both mrt_sfb of mrt_top into the testbench, which doubles their code and
# took 60 CPU-s more per tb_fwd build at -O1, so they stay one class in the builds of mrt_top.
printf '`verilator_config\nno_inline -module "mrt_sfb"\n' >"$out/mrt_top.vlt"

# Every compile goes through ccache, so that the Verilator runtime and the files a mutant
# build shares with its unit build are compiled once per cache. The cache lies in the
# build folder, and a missing ccache fails the build rather than leaving it slow.
if ! command -v ccache >/dev/null 2>&1; then
  echo "FAIL ccache is not on PATH"
  exit 1
fi
export OBJCACHE=ccache
export CCACHE_DIR=${CACHE_DIR:-$root/build/ccache}
# The generated headers are newer than the compile start, and the fast and slow files
# include them through a precompiled header, which ccache handles only with this sloppiness.
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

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

# Unit testbenches whose runs take seconds are compiled without optimization. A tb_sfb
# build takes 70 CPU-s instead of 180 that way, and its runs about four times as long.
# So are the one-run tb_fwd build with NUM_STACKS=1 and the one-run tb_csr parameter
# builds. The other tb_fwd parameter builds stay at -O1, since their three to five runs take
# as much extra time as the 150 to 200 CPU-s saved on the compile, or more. So does the
# default tb_csr build, whose lane_saturation run takes 100 CPU-s at -O0 and 13 at -O1, for
# 20 CPU-s more on the compile.
# Every other build takes -O1 in place of Verilator's -Os, because with coverage points gcc
# took over ten minutes on one 1.2 MB file of tb_fwd at -Os and 9 s at -O1.
# Files compiled without optimization take the precompiled header of the slow files, which
# has the same flags, so that the header of the fast files is built only at -O1. The make
# variable reference is passed on unexpanded.
unoptimized='OPT_FAST=-O0 VK_PCH_I_FAST=$(VK_PCH_I_SLOW)'
build_flags() {
  case "$1 $2" in
    "tb_csr "*-G* | "tb_lane "* | "tb_lpc "* | "tb_lrx "* | "tb_sb "* | "tb_sfb "* | \
      "tb_trn "* | "tb_wrappers "* | "tb_fwd "*"-GNUM_STACKS=1 "*)
      echo "$unoptimized -o V${1}__pch.h.fast.gch" ;;
    *) echo "OPT_FAST=-O1" ;;
  esac
}

# compile each distinct build once
build_one() {
  IFS='|' read -r tb key opts <<<"$1"
  dir="$out/$key"
  mkdir -p "$dir"
  model_opts=""
  case $tb in tb_fwd | tb_top) model_opts="$out/mrt_top.vlt" ;; esac
  # Test code takes little of the run time, but gcc takes minutes to optimize the large
  # coroutines that Verilator makes of it. scripts/model_bundles.py names the files that hold
  # only test code, and any file over 8 MB, which are compiled without optimization first, and
  # it bundles the small files. The rest takes the flags of build_flags(). The makes take
  # their slots from the jobserver of the make that runs this.
  # shellcheck disable=SC2086
  if verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module "$tb" \
    $coverage_opts $model_opts -f "dv/tb/$tb.f" $opts --Mdir "$dir" -o sim >"$dir/build.log" 2>&1 &&
    groups=$(scripts/model_bundles.py "$dir" "V$tb" 2>>"$dir/build.log") &&
    classes=("VM_CLASSES_FAST=$(sed -n 1p <<<"$groups")" "VM_CLASSES_SLOW=$(sed -n 2p <<<"$groups")") &&
    test_objects=$(sed -n 3p <<<"$groups") &&
    make -s -C "$dir" -f "V$tb.mk" "${classes[@]}" "V${tb}__pch.h.slow.gch" >>"$dir/build.log" 2>&1 &&
    { [ -z "$test_objects" ] ||
      make -s -C "$dir" -f "V$tb.mk" "${classes[@]}" $test_objects $unoptimized \
        -o "V${tb}__pch.h.fast.gch" >>"$dir/build.log" 2>&1; } &&
    make -s -C "$dir" -f "V$tb.mk" "${classes[@]}" \
      $(for object in $test_objects; do echo "-o $object"; done) \
      $(build_flags "$tb" "$opts") sim >>"$dir/build.log" 2>&1; then
    echo "built $key"
    # CPU time of the compile, for the run-time budget
    times >"$dir/times.txt"
    tail -1 "$dir/times.txt" | sed "s/^/cpu build /" >>"$dir/build.log"
  else
    echo "BUILD FAILED $key (see $dir/build.log)"
  fi
}

run_one() {
  IFS='|' read -r tb name key opts plus <<<"$1"
  log="$out/logs/$tb.$name.log"
  if [ ! -x "$out/$key/sim" ]; then
    echo "FAIL $tb/$name (no build)" >"$log"
    echo "FAIL $tb/$name no build"
    return
  fi
  # Every run starts from its own random flop values, seeded from its name so that it reproduces.
  seed=$(printf '%s' "$tb/$name" | cksum | awk '{ print $1 % 2147483646 + 1 }')
  echo "verilator seed $seed" >"$log"
  data=""
  [ -n "$coverage_opts" ] && data="+verilator+coverage+file+$out/coverage/$tb.$name.dat"
  # shellcheck disable=SC2086
  /usr/bin/time -f "cpu run %U %S" -a -o "$log" timeout "${RUN_TIMEOUT:-900}" "$out/$key/sim" \
    +verilator+rand+reset+2 +verilator+seed+$seed $data $plus >>"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log" && ! grep -q -e '^FAIL' -e '%Error' "$log"; then
    echo "PASS $tb/$name"
  else
    echo "FAIL $tb/$name rc=$rc"
  fi
}

# The source size of a testbench stands in for its build time.
source_bytes() {
  local list=$1 first rest
  while read -r first rest; do
    case $first in
      '' | '#'* | +*) ;;
      -f) source_bytes "$rest" ;;
      *) wc -c <"$first" ;;
    esac
  done <"$list" | awk '{ total += $1 } END { print total + 0 }'
}

# Builds and runs share one make, so that the runs of a build start as soon as it is
# built and every compile and run takes a slot of the same JOBS. Every build is started
# before any run, the largest testbenches first, so that the tail is short.
for tb in $(cut -d'|' -f1 "$out/runs.txt" | sort -u); do
  echo "$(source_bytes "dv/tb/$tb.f") $tb"
done | sort -rn | while read -r _ tb; do
  grep "^$tb|" "$out/runs.txt"
done >"$out/runs.ordered"

rm -rf "$out/verdicts"
mkdir -p "$out/verdicts"
{
  echo "SHELL := /bin/bash"
  number=0
  goals=""
  while IFS='|' read -r _ _ key _; do
    number=$((number + 1))
    goals="$goals run-$number"
    echo "run-$number: build-$key"
    echo "	@run_one \"\$\$(sed -n ${number}p $out/runs.ordered)\" >$out/verdicts/$number"
  done <"$out/runs.ordered"
  builds=""
  while IFS= read -r build; do
    key=$(cut -d'|' -f2 <<<"$build")
    builds="$builds build-$key"
    echo "build-$key:"
    echo "	+@build_one '$build'"
  done < <(cut -d'|' -f1,3,4 "$out/runs.ordered" | awk '!seen[$0]++')
  echo "all:$builds$goals"
  echo ".PHONY: all$builds$goals"
} >"$out/jobs.mk"

export -f build_one run_one build_flags
export out coverage_opts unoptimized
make -s -k -j "$jobs" -f "$out/jobs.mk" all
cat "$out"/verdicts/* 2>/dev/null | sort >"$out/results.txt"
verdicts=$(wc -l <"$out/results.txt")
runs=$(wc -l <"$out/runs.ordered")
[ "$verdicts" -eq "$runs" ] || echo "FAIL $verdicts verdicts for $runs runs"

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

ccache --print-stats | awk -v dir="$CCACHE_DIR" '
  $1 ~ /^(direct|preprocessed)_cache_hit$/ { hits += $2 }
  $1 == "cache_miss" { misses = $2 }
  END { printf "object cache %s: %d hits, %d misses so far\n", dir, hits, misses }'
echo "known failing, listed in doc/known_issues.rst: $xfailed"
echo "skipped: long runs (*_long), run with LONG=1 or make test-long"
echo "$passed passed, $failed failed, $skipped skipped"
[ $failed -eq 0 ] && [ $passed -gt 0 ] && [ "$verdicts" -eq "$runs" ]
