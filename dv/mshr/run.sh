#!/usr/bin/env bash
# MSHR file testbench

unit=mshr
top=pt_mshr_tb
sources=(-f "${MSHR_FILELIST:-rtl/pt_llc.f}" dv/mshr/pt_mshr_tb.sv)
vflags=(-Wno-MULTIDRIVEN)
seeds=${MSHR_SEEDS:-}
jobs=${MSHR_JOBS:-2}
limit=300

# Seed, then the settings of that run
runs=(
  "1 +ready_pct=100"
  "2 +ready_pct=70"
  "3 +ready_pct=30"
)

# Count the tests of a seed; a seed that stops early counts as one more failure
check_seed() {
  local seed=$1 log=$2 status=$3
  grep -E "mshr: test .* (passed|FAILED)" "$log" | sed 's/^\[[0-9]*\] /  /'
  seed_passed=$(grep -c "mshr: test .* passed" "$log")
  seed_failed=$(grep -c "mshr: test .* FAILED" "$log")
  if [[ $status -ne 0 ]] || ! grep -q "^mshr: seed $seed: " "$log"; then
    seed_failed=$((seed_failed + 1))
    grep -m 12 -E "ERROR|%Error|Assertion" "$log" | sed 's/^/  /'
    echo "mshr: seed $seed stopped early (log ${log#"$root"/})"
  elif [[ $seed_failed -ne 0 ]]; then
    grep -m 12 -E "ERROR" "$log" | sed 's/^/  /'
    echo "mshr: seed $seed FAILED (log ${log#"$root"/})"
  fi
}

source "$(dirname "$0")/../run_unit.sh"
