#!/usr/bin/env bash
# Synthesis and timing at the slow corner
# Usage: tools/synth.sh TOP FILE_LIST SDC OUTPUT_DIR

set -euo pipefail

top=$1
list=$2
sdc=$3
out=$4
threads=${SYNTH_THREADS:-$(nproc)}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/lib" ]; then
  echo "synth: FAILED, FLOW_HOME must name the OpenROAD flow scripts with the asap7 platform"
  exit 1
fi

# Run gatesyn on the whole list
mkdir -p "$out"
rm -f "$out/summary.txt" "$out/run.json"
log=$out/synth.log
echo "synth: gatesyn on $top from $list with $sdc, $threads threads, log in $log"
start=$SECONDS
status=0
gatesyn --run-record "$out/run.json" tools/synth.tcl "$top" "$list" "$sdc" "$out" "$threads" \
  >"$log" 2>&1 || status=$?
echo "synth: finished in $((SECONDS - start)) s with exit code $status"

# Show the errors and the estimate of the layout
grep -e '^ERROR' -e 'FLOW-040' -e 'FLOW-046' "$log" || true
if [ "$status" -ne 0 ] || [ ! -s "$out/summary.txt" ]; then
  echo "synth: FAILED, no report in $out (see $log)"
  exit 1
fi

cat "$out/summary.txt"
echo "synth: netlist and reports in $out (worst_paths.txt, unit_paths.txt, failing_endpoints.txt)"
