#!/usr/bin/env bash
# Compile and run a SystemVerilog testbench in poppy
# Usage: tools/sim_sv.sh TOP FILE_LIST TESTBENCH [PLUSARGS...]
set -euo pipefail
top=$1
list=$2
testbench=$3
shift 3
exec poppy sim -f "$list" "$testbench" --top "$top" "$@"
