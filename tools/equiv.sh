#!/usr/bin/env bash
# Equivalence of a routed netlist to its RTL
# Usage: tools/equiv.sh TOP SYNTH_DIR NETLIST OUTPUT_DIR

set -euo pipefail

top=$1
synth=$2
netlist=$3
out=$4
budget=${EQUIV_WALL_S:-1200}
lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}/platforms/asap7/lib/NLDM

# Place the inputs one folder below the working folder, as real files
rm -rf "$out"
mkdir -p "$out/in"
cp "$synth/ref.v" "$synth/ref.v.boxes" "$out/in/"
cp "$netlist" "$out/in/net.v"
cp -r "$synth/stages" "$out/in/stages"

libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib* | sed "s/.*/  - '&'/")
for macro in fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  libs="$libs
  - '$lib_dir/$macro.lib'"
done

# Name the clock, unless the unit is combinational
clock_line="clock: ['i_clk']"
if ! grep -q -E '^\s*input\b.*\bi_clk\b' "$out/in/ref.v"; then
  clock_line="# combinational, no clock"
fi

# Write the job
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files:
$libs
mode: replace
golden_x: free
coarse_cells: true
$clock_line
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'equiv.log'
JOB

echo "equiv: eqcheck of $top, routed netlist against the RTL, budget $budget s"
status=0
(cd "$out" && eqcheck --config job.yaml >run.out 2>&1) || status=$?
tail -3 "$out/run.out"
if [ "$status" -ne 0 ]; then
  echo "equiv: $top FAILED, eqcheck exit code $status"
  exit 1
fi
echo "equiv: $top passed"
