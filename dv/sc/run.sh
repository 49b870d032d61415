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
  "14 +test=sct +vectors=100000"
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

# Build with Verilator, unless SC_SIM names a script that compiles and runs in one step
# (arguments: top, file list, testbench, plusargs)
mkdir -p "$build/logs"
cd "$root" || exit 2
if [[ -n "${SC_SIM:-}" ]]; then
  echo "sc: running in $SC_SIM"
  runner=("$SC_SIM" pt_sc_tb dv/sc/pt_sc.f dv/sc/pt_sc_tb.sv)
else
  echo "sc: building the testbench"
  if ! "$verilator" --binary --timing --assert -j "$jobs" \
      --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style \
      --top-module pt_sc_tb --Mdir "$build/obj" -o pt_sc_tb \
      -f dv/sc/pt_sc.f dv/sc/pt_sc_tb.sv > "$build/logs/build.log" 2>&1; then
    tail -n 40 "$build/logs/build.log"
    echo "sc: build failed"
    echo "0 passed, ${#runs[@]} failed"
    exit 1
  fi
  runner=("$build/obj/pt_sc_tb")
  random_state=1
fi

# Run
passed=0
failed=0
for run in "${runs[@]}"; do
  seed=${run%% *}
  args=${run#* }
  log="$build/logs/seed$seed.log"
  # Start every flop from a random value of the seed, so that nothing relies on initial values
  if [[ -n "${random_state:-}" ]]; then
    args="$args +verilator+rand+reset+2 +verilator+seed+$seed"
  fi
  echo "sc: seed $seed $args"
  if timeout 600 "${runner[@]}" "+seed=$seed" $args > "$log" 2>&1 \
      && grep -q "^PASS seed $seed " "$log" && ! grep -qE "ERROR|%Error" "$log"; then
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
