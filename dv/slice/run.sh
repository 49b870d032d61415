#!/usr/bin/env bash
# Slice testbench: build, then run the fixed seeds
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/dv_slice"
verilator=${VERILATOR:-verilator}
filelist=${SLICE_FILELIST:-rtl/pt_llc.f}
jobs=${SLICE_JOBS:-$(nproc)}

# Seed, then the settings of that run
runs=(
  "1 +requests=20000"
  "2 +requests=20000 +full_pct=10"
  "3 +requests=20000 +read_pct=80 +tags=40"
  "4 +requests=20000 +mask_change_pct=20"
  "5 +requests=20000 +enable=0"
  "6 +requests=20000 +ready_pct=30 +mem_ready_pct=30"
  "7 +requests=20000 +sets=1 +tags=20 +outstanding=64"
  "8 +requests=20000 +min_latency=60 +max_latency=400"
  "9 +requests=20000 +reset_at=9000"
  "10 +requests=20000 +narrow=0 +sets=8 +tags=40"
  "11 +requests=20000 +sets=1 +tags=2 +narrow=2 +same_line_pct=50 +gap_max=3"
  "12 +requests=20000 +sets=1 +tags=3 +narrow=2 +mask_change_pct=100 +same_line_pct=50"
  "13 +requests=20000 +sets=2 +tags=4 +narrow=2 +same_line_pct=80 +full_pct=60"
  "14 +requests=20000 +sets=1 +tags=18 +narrow=0 +same_line_pct=30 +outstanding=96"
  "15 +requests=20000 +toggle_pct=5 +mask_change_pct=10 +gap_max=2"
  "16 +requests=20000 +retention=1 +sets=2 +tags=30 +narrow=0"
  "17 +requests=20000 +retention=2 +sets=2 +tags=30 +narrow=0"
  "18 +requests=20000 +retention=1 +sets=1 +tags=24 +same_line_pct=30 +mask_change_pct=20"
  "19 +requests=20000 +retention=2 +sets=3 +tags=30 +narrow=2 +mask_change_pct=50 +full_pct=60"
  "20 +requests=20000 +retention=1 +sets=2 +tags=40 +narrow=0 +toggle_pct=5 +reset_at=9000"
  "21 +requests=20000 +retention=2 +sets=1 +tags=30 +narrow=0 +same_line_pct=50 +gap_max=2 +min_latency=60 +max_latency=400"
)
if [[ -n "${SLICE_SEEDS:-}" ]]; then
  selected=()
  for run in "${runs[@]}"; do
    for seed in $SLICE_SEEDS; do
      [[ "${run%% *}" == "$seed" ]] && selected+=("$run")
    done
  done
  runs=("${selected[@]}")
fi

# Build with Verilator, unless SLICE_SIM names a script that compiles and runs in one step
# (arguments: top, file list, testbench, plusargs)
mkdir -p "$build/logs"
cd "$root" || exit 2
if [[ -n "${SLICE_SIM:-}" ]]; then
  echo "slice: running in $SLICE_SIM"
  runner=("$SLICE_SIM" pt_slice_tb "$filelist" dv/slice/pt_slice_tb.sv)
else
  echo "slice: building the testbench"
  if ! "$verilator" --binary --timing --assert -j "$jobs" \
      -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
      --top-module pt_slice_tb --Mdir "$build/obj" -o pt_slice_tb \
      -f "$filelist" dv/slice/pt_slice_tb.sv > "$build/logs/build.log" 2>&1; then
    tail -n 40 "$build/logs/build.log"
    echo "slice: build failed"
    echo "0 passed, ${#runs[@]} failed"
    exit 1
  fi
  runner=("$build/obj/pt_slice_tb")
fi

# Run
passed=0
failed=0
for run in "${runs[@]}"; do
  seed=${run%% *}
  args=${run#* }
  log="$build/logs/seed$seed.log"
  echo "slice: seed $seed $args"
  if timeout 600 "${runner[@]}" "+seed=$seed" $args > "$log" 2>&1 \
      && grep -q "^PASS seed $seed" "$log"; then
    passed=$((passed + 1))
    echo "slice: seed $seed passed ($(grep -c ERROR "$log") errors)"
  else
    failed=$((failed + 1))
    grep -m 12 -E "ERROR|FAIL|no response|  read |  write |%Error" "$log" | sed 's/^/  /'
    echo "slice: seed $seed FAILED (log $log)"
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
