#!/usr/bin/env bash
# Set walker testbench: build, then run the fixed seeds
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/dv_walker"
verilator=${VERILATOR:-verilator}
jobs=${WALKER_JOBS:-2}

# Seed, then the settings of that run
runs=(
  "1 +slices_log2=2 +car_ways=2 +exit=1"
  "2 +slices_log2=1 +car_ways=1 +exit=2 +reset_walk=2"
  "3 +slices_log2=0 +car_ways=16 +exit=0"
  "4 +slices_log2=2 +car_ways=16 +exit=2 +mem_ready=0"
  "5 +slices_log2=1 +car_ways=2 +exit=1 +overlap=1 +busy_pct=20 +retry_pct=20"
  "6 +slices_log2=0 +car_ways=1 +exit=1 +max_latency=20 +ready_pct=30 +reset_walk=4"
  "7 +slices_log2=2 +car_ways=1 +exit=0 +overlap=1 +density=60"
  "8 +slices_log2=1 +car_ways=16 +exit=1 +mem_ready=0 +busy_pct=15"
  "9 +slices_log2=0 +car_ways=2 +exit=2 +maint=10 +retry_pct=30"
)
if [[ -n "${WALKER_SEEDS:-}" ]]; then
  selected=()
  for run in "${runs[@]}"; do
    for seed in $WALKER_SEEDS; do
      [[ "${run%% *}" == "$seed" ]] && selected+=("$run")
    done
  done
  runs=("${selected[@]}")
fi

# Build
mkdir -p "$build/logs"
cd "$root" || exit 2
echo "walker: building the testbench"
if ! "$verilator" --binary --timing --assert -j "$jobs" \
    -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
    --top-module pt_walker_tb --Mdir "$build/obj" -o pt_walker_tb \
    rtl/pt_pkg.sv rtl/pt_walk_pkg.sv rtl/pt_find_first.sv rtl/pt_fifo.sv \
    rtl/pt_walk_poison.sv rtl/pt_set_walker.sv \
    rtl/pt_maint_ctrl.sv dv/walker/pt_walker_tb.sv \
    > "$build/logs/build.log" 2>&1; then
  tail -n 40 "$build/logs/build.log"
  echo "walker: build failed"
  echo "0 passed, ${#runs[@]} failed"
  exit 1
fi

# Run
passed=0
failed=0
for run in "${runs[@]}"; do
  seed=${run%% *}
  args=${run#* }
  log="$build/logs/seed$seed.log"
  echo "walker: seed $seed $args"
  if timeout 600 "$build/obj/pt_walker_tb" "+seed=$seed" $args > "$log" 2>&1 \
      && grep -q "^PASS seed $seed" "$log"; then
    passed=$((passed + 1))
    echo "walker: seed $seed passed ($(grep -c "done:" "$log") commands)"
  else
    failed=$((failed + 1))
    grep -m 12 -E "ERROR|FAIL|%Error|Assertion" "$log" | sed 's/^/  /'
    echo "walker: seed $seed FAILED (log $log)"
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
