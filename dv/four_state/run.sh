#!/usr/bin/env bash
# Top-level tests in the four-state testbench
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
# shellcheck source=dv/lib.sh
source "$root/dv/lib.sh"
# Settings from the environment: the script that compiles and runs a SystemVerilog testbench,
# the test list, parallel tests, a test-name filter, the design's file list, the work folder,
# the time limit of one test in seconds, and the modules that start from a random state
sim=${FOUR_STATE_SIM:-}
list=${FOUR_STATE_TESTLIST:-$root/dv/tests/sim_subset}
jobs=${FOUR_STATE_JOBS:-2}
filter=${FOUR_STATE_FILTER:-.}
filelist=${FOUR_STATE_FILELIST:-rtl/pt_llc.f}
work=${FOUR_STATE_WORK:-$root/build/dv/four_state}
limit=${FOUR_STATE_TIMEOUT:-900}
random_modules=${FOUR_STATE_RANDOM:-pt_ram_1p pt_ram_1r1w}
known="$root/dv/tests/known_failures.txt"
cxx=${CXX:-g++}
library="$work/pt_llc_tb.so"

cd "$root" || exit 2
mkdir -p "$work/logs" "$work/obj"
if [[ -z "$sim" ]]; then
  echo "no simulator script given (FOUR_STATE_SIM)"
  echo "0 passed, 1 failed"
  exit 1
fi
if [[ ! -f "$list" ]]; then
  echo "no test list at $list"
  echo "0 passed, 1 failed"
  exit 1
fi

# Build the C++ harness as the testbench's DPI-C library, with the standard DPI header that
# Verilator ships
echo "building the DPI-C harness with $cxx"
if ! dpi_root=$(verilator --getenv VERILATOR_ROOT 2>/dev/null) \
    || [[ ! -f "$dpi_root/include/vltstd/svdpi.h" ]]; then
  echo "no svdpi.h found through verilator"
  echo "0 passed, 1 failed"
  exit 1
fi
sources=()
for file in dv/tb/*.cpp dv/four_state/*.cpp; do
  case $(basename "$file") in
    main.cpp | verilated_dut.cpp) ;;
    *) sources+=("$file") ;;
  esac
done
cxxflags=(-std=c++17 -O1 -fPIC -Idv/tb -Idv/four_state "-I$dpi_root/include/vltstd")

# Recompile an object when its source or any header is newer
newest_header=$(ls -t dv/tb/*.h dv/four_state/*.h | head -n 1)
compile_one() {
  local source=$1 object
  object="$work/obj/$(basename "${source%.cpp}").o"
  [[ -f "$object" && ! "$source" -nt "$object" && ! "$newest_header" -nt "$object" ]] && return 0
  "$cxx" "${cxxflags[@]}" -c "$source" -o "$object" 2>"$object.log" || {
    cat "$object.log"
    rm -f "$object"
    return 1
  }
}
build_failed=0
for source in "${sources[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n || build_failed=1; done
  hold_slot compile_one "$source" &
done
while (($(jobs -rp | wc -l) > 0)); do wait -n || build_failed=1; done
objects=()
for source in "${sources[@]}"; do objects+=("$work/obj/$(basename "${source%.cpp}").o"); done
if [[ $build_failed -ne 0 ]] || ! "$cxx" -shared -o "$library" "${objects[@]}"; then
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Known failures
load_known_failures "$known" four_state || {
  echo "0 passed, 1 failed"
  exit 1
}

results=$(mktemp -d "$work/results.XXXXXX")
trap 'rm -rf "$results"' EXIT

# Run one test; a pass needs exit status 0 and the harness's PASS line
run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$work/logs/${name}_${seed}.log"
  local start end status verdict extra=""
  start=$(date +%s)
  SIM_DUT="$random_modules" SIM_LIB="$library" timeout "$limit" \
    "$sim" pt_llc_tb "$filelist" dv/four_state/pt_llc_tb.sv dv/tb/pt_audit.sv \
    "+test=$name" "+seed=$seed" "$@" >"$log" 2>&1
  status=$?
  end=$(date +%s)
  verdict=FAIL
  [[ $status -eq 0 ]] && grep -q "^PASS $name seed $seed:" "$log" && verdict=PASS

  # A planted unknown output must be the fault that was found
  if [[ " $* " == *" +plant_x="* ]] && ! grep -q "^X or Z on " "$log"; then
    verdict=FAIL
  fi
  [[ $status -eq 124 ]] && extra=" (timed out)"
  grep -h '^MEASURE' "$log" | sed 's/^/    /'
  if [[ $verdict == FAIL ]]; then
    grep -m 6 -A 1 -E "^X or Z|ERROR|^FAIL| FAULT " "$log" | grep -v "^--" | sed 's/^/    /'
  fi
  echo "$verdict $name seed $seed in $((end - start)) s$extra"
  echo "$verdict" >"$results/${name}_${seed}"
}

selected=$(count_selected "$list" "$filter")
echo "running $selected tests four-state, $jobs at a time"
if [[ $selected -eq 0 ]]; then
  echo "no test matches '$filter'"
  echo "0 passed, 1 failed"
  exit 1
fi

run_selected "$list" "$filter" "$jobs"

# Summary
summarize_results "$list" "$filter" "$results" "${work#"$root"/}/logs"
