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
# without runs (DV_BUILD_ONLY=1) and the seeds (DV_SEEDS=first runs the first listed seed of
# each test and its arguments, and the seeds of dv/tests/tier_seeds; all runs every seed)
verilate=${DV_VERILATE:-verilator}
jobs=${DV_JOBS:-$(nproc)}
filter=${DV_FILTER:-.}
filelist=${DV_FILELIST:-rtl/pt_llc.f}
coverage=${DV_COVERAGE:-0}
suffix=""
[[ $coverage == 1 ]] && suffix=_cov
work=${DV_WORK:-"$build/$(basename "$filelist" .f)$suffix"}
limit=${DV_TIMEOUT:-900}
seeds=${DV_SEEDS:-all}
tier_seeds="$root/dv/tests/tier_seeds"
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

# Keep the first seed of each test and its arguments, and the added seeds
case $seeds in
  all) ;;
  first)
    added=()
    [[ -f "$tier_seeds" ]] && added=("$tier_seeds")
    if ! awk -v added_file="$tier_seeds" '
      NF == 0 || $1 ~ /^#/ { next }
      FILENAME == added_file { added[$1 " " $2] = 1; next }
      {
        config = $1
        for (i = 3; i <= NF; i++) config = config " " $i
        if (!(config in seen) || ($1 " " $2) in added) print
        seen[config] = 1
        listed[$1 " " $2] = 1
      }
      END {
        for (run in added) {
          if (!(run in listed)) {
            print "dv/tests/tier_seeds: no run " run " in the test lists" >"/dev/stderr"
            missing = 1
          }
        }
        exit missing
      }' "${added[@]}" "$list" >"$list.tier"; then
      echo "0 passed, 1 failed"
      exit 1
    fi
    mv "$list.tier" "$list"
    echo "seeds: the first of each test and its arguments${added:+, and those of dv/tests/tier_seeds}"
    ;;
  *)
    echo "DV_SEEDS is $seeds, not first or all"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

# Build
echo "building the testbench with $verilate"
cd "$root" || exit 2
rm -f "$work/verdicts.txt"
digest=$(source_digest "$root")
# Build under a lock, so runs started together share one build
exec 9>"$work/build.lock"
flock 9
# shellcheck disable=SC2086
if ! $verilate --cc --exe --build -j "$jobs" \
    --top-module pt_llc --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Mdir "$objdir" -o pt_llc_tb \
    --output-groups 0 --output-split-cfuncs 2000 \
    -CFLAGS "-std=c++17 -I$root/dv/tb" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    "${cover_flags[@]}" ${DV_VFLAGS:-} \
    -f "$filelist" $(ls dv/tb/*.sv 2>/dev/null) dv/tb/*.cpp >"$work/logs/build.log" 2>&1; then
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
  local start end status
  start=$(date +%s)
  # Each run writes its own coverage file, merged by the coverage report
  local cover_file=()
  [[ $coverage == 1 ]] && cover_file=("+verilator+coverage+file+$work/coverage/${name}_${seed}.dat")
  timeout "$limit" "$binary" "+test=$name" "+seed=$seed" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" "${cover_file[@]}" "$@" >"$log" 2>&1
  status=$?
  end=$(date +%s)
  local verdict=PASS
  [[ $status -ne 0 ]] && verdict=FAIL
  local extra=""
  [[ $status -eq 124 ]] && extra=" (timed out)"
  grep -h '^MEASURE' "$log" | sed 's/^/    /'
  echo "$verdict $name seed $seed in $((end - start)) s$extra"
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
