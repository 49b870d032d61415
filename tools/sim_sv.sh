#!/usr/bin/env bash
# Compile and run a SystemVerilog testbench in poppy
# Usage: tools/sim_sv.sh TOP FILE_LIST TESTBENCH [PLUSARGS...]
# With SIM_DUT set, that module starts from a random state drawn from the run's +seed=.
set -euo pipefail
top=$1
list=$2
testbench=$3
shift 3

# Draw the design's start state from the seed
start=()
if [[ -n "${SIM_DUT:-}" ]]; then
  seed=1
  for arg in "$@"; do
    [[ $arg == +seed=* ]] && seed=${arg#+seed=}
  done
  start=(--two-state="random:$seed" --two-state-module "$SIM_DUT")
fi

exec poppy sim -f "$list" "$testbench" --top "$top" "${start[@]}" "$@"
