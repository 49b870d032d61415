#!/usr/bin/env bash
# Set-cooperation unit testbench: build, then run the fixed seeds
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/dv_sc"
verilator=${VERILATOR:-verilator}
jobs=${SC_JOBS:-2}

# Seed, then the settings of that run
runs=(
  "1 +test=pressure_directed"
  "2 +test=pressure +cycles=20000"
  "3 +test=pressure +cycles=20000 +pool=24 +up_pct=60"
  "4 +test=pressure +cycles=20000 +alpha_mode=2"
  "5 +test=pressure +cycles=20000 +pool=64 +reset_at=7011"
  "6 +test=decide_directed"
  "7 +test=decide +vectors=200000"
  "8 +test=decide +vectors=200000"
  "9 +test=retq +cycles=20000"
  "10 +test=retq +cycles=20000 +push_pct=100 +ready_pct=30 +wb_ready_pct=20"
  "11 +test=retq +cycles=20000 +data_delay=14 +noway_pct=40 +latency=2"
  "12 +test=retq +cycles=20000 +push_pct=80 +retry_pct=40 +reject_pct=40"
  "13 +test=retq +cycles=20000 +push_pct=60 +reset_at=9001"
)
if [[ -n "${SC_SEEDS:-}" ]]; then
  selected=()
  for run in "${runs[@]}"; do
    for seed in $SC_SEEDS; do
      [[ "${run%% *}" == "$seed" ]] && selected+=("$run")
    done
  done
  runs=("${selected[@]}")
fi

# Build with Verilator
mkdir -p "$build/logs"
cd "$root" || exit 2
echo "sc: building the testbench"
if ! "$verilator" --binary --timing --assert -j "$jobs" \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module pt_sc_tb --Mdir "$build/obj" -o pt_sc_tb \
    rtl/pt_pkg.sv rtl/pt_sc_pkg.sv rtl/pt_find_first.sv rtl/pt_sc_pressure.sv \
    rtl/pt_sc_decide.sv rtl/pt_retq.sv dv/sc/pt_sc_tb.sv > "$build/logs/build.log" 2>&1; then
  tail -n 40 "$build/logs/build.log"
  echo "sc: build failed"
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
  echo "sc: seed $seed $args"
  if timeout 600 "$build/obj/pt_sc_tb" "+seed=$seed" $args > "$log" 2>&1 \
      && grep -q "^PASS seed $seed " "$log"; then
    passed=$((passed + 1))
    echo "sc: seed $seed passed"
  else
    failed=$((failed + 1))
    grep -m 12 -E "ERROR|FAIL|%Error|Assertion" "$log" | sed 's/^/  /'
    echo "sc: seed $seed FAILED (log $log)"
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
