#!/usr/bin/env bash
# Compile and run a SystemVerilog testbench in poppy
# Usage: tools/sim_sv.sh TOP FILE_LIST TESTBENCH [FILES...] [PLUSARGS...]
# With SIM_DUT set, the modules it names start from a random state drawn from the run's +seed=.
# With SIM_LIB set, poppy loads that shared library (FILE.so) for the DPI-C functions.
set -euo pipefail
top=$1
list=$2
testbench=$3
shift 3

# Draw the named modules' start state from the seed
start=()
if [[ -n "${SIM_DUT:-}" ]]; then
  seed=1
  for arg in "$@"; do
    [[ $arg == +seed=* ]] && seed=${arg#+seed=}
  done
  start=(--two-state="random:$seed")
  for module in $SIM_DUT; do
    start+=(--two-state-module "$module")
  done
fi

# Load the DPI-C library
library=()
[[ -n "${SIM_LIB:-}" ]] && library=(-sv_lib "${SIM_LIB%.so}")

exec poppy sim -f "$list" "$testbench" --top "$top" "${start[@]}" "${library[@]}" "$@"
