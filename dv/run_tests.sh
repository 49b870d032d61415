#!/usr/bin/env bash
# Top-level test runner
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
# shellcheck source=dv/lib.sh
source "$root/dv/lib.sh"
build="$root/build/dv"
lists=${DV_TESTLIST:-$(ls "$root"/dv/tests/testlist*)}
known="$root/dv/tests/known_failures.txt"
# Settings from the environment: the verilating command, extra options (coverage),
# parallel tests, a test-name filter, the design's file list, another test list,
# the work folder, the time limit of one test in seconds, coverage (DV_COVERAGE=1), a build
# without runs (DV_BUILD_ONLY=1), the seeds (DV_SEEDS=tier runs the CI tier of
# dv/tests/tier in its order; all runs every seed) and the compiler's optimization of the model
# (DV_OPT)
verilate=${DV_VERILATE:-verilator}
jobs=${DV_JOBS:-$(nproc)}
filter=${DV_FILTER:-.}
filelist=${DV_FILELIST:-rtl/pt_llc.f}
coverage=${DV_COVERAGE:-0}
suffix=""
[[ $coverage == 1 ]] && suffix=_cov
work=${DV_WORK:-"$build/$(basename "$filelist" .f)$suffix"}
limit=${DV_TIMEOUT:-900}
opt=${DV_OPT:--O1}
seeds=${DV_SEEDS:-all}
tier="$root/dv/tests/tier"
objdir="$work/obj"
binary="$objdir/pt_llc_tb"

mkdir -p "$work/logs"
cover_flags=()
if [[ $coverage == 1 ]]; then
  rm -rf "$work/coverage"
  mkdir -p "$work/coverage"
  cover_flags=(--coverage-line --coverage-user)
fi
results=$(mktemp -d "$work/results.XXXXXX")
trap 'rm -rf "$results"' EXIT
# Join the test lists
list="$results/testlist"
for file in $lists; do
  if [[ ! -f "$file" ]]; then
    echo "no test list at $file"
    echo "0 passed, 1 failed"
    exit 1
  fi
  cat "$file" >>"$list"
done

# Keep the runs of the CI tier, longest first
case $seeds in
  all) ;;
  tier)
    if ! tier_runs "$list" "$tier" >"$list.tier"; then
      echo "0 passed, 1 failed"
      exit 1
    fi
    mv "$list.tier" "$list"
    echo "seeds: the CI tier of dv/tests/tier, $(grep -c . "$list") runs"
    ;;
  *)
    echo "DV_SEEDS is $seeds, not tier or all"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

# Build
echo "building the testbench with $verilate"
cd "$root" || exit 2
rm -f "$work/verdicts.txt"
digest=$(source_digest "$root")
# The credit channel checker binds to RTL instance paths, so a netlist build goes without it
checkers=()
[[ $filelist == rtl/pt_llc.f ]] && checkers=(dv/formal/credit_props.sv dv/formal/credit_bind.sv)
# Build under a lock, so runs started together share one build, and in a job slot
exec 9>"$work/build.lock"
flock 9
# shellcheck disable=SC2086
if ! hold_slot $verilate --cc --exe --build -j "$jobs" \
    --top-module pt_llc --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Mdir "$objdir" -o pt_llc_tb \
    --output-groups 0 --output-split-cfuncs 2000 \
    -CFLAGS "-std=c++17 -I$root/dv/tb" \
    -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt" \
    "${cover_flags[@]}" ${DV_VFLAGS:-} \
    -f "$filelist" "${checkers[@]}" \
    $(ls dv/tb/*.sv 2>/dev/null) dv/tb/*.cpp >"$work/logs/build.log" 2>&1; then
  tail -n 40 "$work/logs/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
flock -u 9
if [[ ${DV_BUILD_ONLY:-0} == 1 ]]; then
  echo "built, no test run"
  exit 0
fi

# Known failures
load_known_failures "$known" || {
  echo "0 passed, 1 failed"
  exit 1
}

# Run one test; prints its line and leaves its result
run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$work/logs/${name}_${seed}.log"
  local start end status cpu
  start=$(date +%s)
  # Each run writes its own coverage file, merged by the coverage report
  local cover_file=()
  [[ $coverage == 1 ]] && cover_file=("+verilator+coverage+file+$work/coverage/${name}_${seed}.dat")
  # Note the CPU time too, because the wall time grows with the machine's load
  local TIMEFORMAT='%0U %0S'
  { time timeout "$limit" "$binary" "+test=$name" "+seed=$seed" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "${cover_file[@]}" "$@" >"$log" 2>&1; } \
    2>"$log.cpu"
  status=$?
  end=$(date +%s)
  cpu=$(awk '{ print $1 + $2 }' "$log.cpu" 2>/dev/null)
  local verdict=PASS
  [[ $status -ne 0 ]] && verdict=FAIL
  local extra=""
  [[ $status -eq 124 ]] && extra=" (timed out)"
  grep -h '^MEASURE' "$log" | sed 's/^/    /'
  echo "$verdict $name seed $seed in $((end - start)) s$extra, ${cpu:-?} s of CPU"
  echo "$verdict" >"$results/${name}_${seed}"
}

selected=$(count_selected "$list" "$filter")
echo "running $selected tests, $jobs at a time"
if [[ $selected -eq 0 ]]; then
  echo "no test matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

run_selected "$list" "$filter" "$jobs"
write_verdicts "$list" "$filter" "$results" "$digest" "$work/verdicts.txt"

# Summary
summarize_results "$list" "$filter" "$results" "${work#"$root"/}/logs"
