#!/usr/bin/env bash
# MSHR file testbench: build, then run the fixed seeds
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/dv_mshr"
verilator=${VERILATOR:-verilator}
filelist=${MSHR_FILELIST:-rtl/pt_llc.f}
jobs=${MSHR_JOBS:-2}

# Seed, then the settings of that run
runs=(
  "1 +ready_pct=100"
  "2 +ready_pct=70"
  "3 +ready_pct=30"
)
if [[ -n "${MSHR_SEEDS:-}" ]]; then
  selected=()
  for run in "${runs[@]}"; do
    for seed in $MSHR_SEEDS; do
      [[ "${run%% *}" == "$seed" ]] && selected+=("$run")
    done
  done
  runs=("${selected[@]}")
fi

mkdir -p "$build/logs"
cd "$root" || exit 2
echo "mshr: building the testbench"
if ! "$verilator" --binary --timing --assert -j "$jobs" \
    -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
    --top-module pt_mshr_tb --Mdir "$build/obj" -o pt_mshr_tb \
    -f "$filelist" dv/mshr/pt_mshr_tb.sv > "$build/logs/build.log" 2>&1; then
  tail -n 40 "$build/logs/build.log"
  echo "mshr: build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run every seed and count its tests; a seed that stops early counts as one failure
passed=0
failed=0
for run in "${runs[@]}"; do
  seed=${run%% *}
  args=${run#* }
  log="$build/logs/seed$seed.log"
  echo "mshr: seed $seed $args"
  timeout 300 "$build/obj/pt_mshr_tb" "+seed=$seed" $args > "$log" 2>&1
  status=$?
  grep -E "mshr: test .* (passed|FAILED)" "$log" | sed 's/^\[[0-9]*\] /  /'
  seed_passed=$(grep -c "mshr: test .* passed" "$log")
  seed_failed=$(grep -c "mshr: test .* FAILED" "$log")
  passed=$((passed + seed_passed))
  failed=$((failed + seed_failed))
  if [[ $status -ne 0 ]] || ! grep -q "^mshr: seed $seed: " "$log"; then
    failed=$((failed + 1))
    grep -m 12 -E "ERROR|%Error|Assertion" "$log" | sed 's/^/  /'
    echo "mshr: seed $seed stopped early (log $log)"
  elif [[ $seed_failed -ne 0 ]]; then
    grep -m 12 -E "ERROR" "$log" | sed 's/^/  /'
    echo "mshr: seed $seed FAILED (log $log)"
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
