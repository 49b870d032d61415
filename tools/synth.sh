#!/usr/bin/env bash
# Synthesis and timing at the slow corner
# Usage: tools/synth.sh TOP FILE_LIST SDC OUTPUT_DIR HOLD_SCRIPT

set -euo pipefail

top=$1
list=$2
sdc=$3
out=$4
hold_script=$5
# A fixed thread count by default, because the netlist depends on it
threads=${SYNTH_THREADS:-4}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/lib" ]; then
  echo "synth: FAILED, FLOW_HOME must name the OpenROAD flow scripts with the asap7 platform"
  exit 1
fi

# Run gatesyn on the whole list
mkdir -p "$out"
rm -f "$out/summary.txt" "$out/run.json" "$out/hold_summary.txt"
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

# Time hold at the fast corner with laypnr, since gatesyn times setup only
echo "synth: laypnr hold timing of $out/$top.v at the fast corner, log in $out/hold.log"
start=$SECONDS
status=0
PLATFORM_DIR=$FLOW_HOME/platforms/asap7 HOLD_OUTPUT_DIR=$out HOLD_NETLIST=$out/$top.v \
  HOLD_TOP=$top HOLD_SDC=$sdc laypnr -no_init -threads "$threads" -exit "$hold_script" \
  >"$out/hold.log" 2>&1 || status=$?
echo "synth: hold timing finished in $((SECONDS - start)) s with exit code $status"
if [ "$status" -ne 0 ] || [ ! -s "$out/hold_summary.txt" ]; then
  grep -e '^\[ERROR' -e '^Error' "$out/hold.log" || tail -5 "$out/hold.log"
  echo "synth: FAILED, no hold report in $out (see $out/hold.log)"
  exit 1
fi

# Print the summary with the hold line after the setup line
sed "/^Worst setup slack/r $out/hold_summary.txt" "$out/summary.txt"
echo "synth: netlist and reports in $out (worst_paths.txt, unit_paths.txt, failing_endpoints.txt,"
echo "synth: hold_paths.txt, hold_failing_endpoints.txt)"
