#!/usr/bin/env bash
# Synthesis of one layout unit
# Usage: tools/unit_synth.sh TOP PARAMETERS FILE_LIST SDC OUTPUT_DIR
# PARAMETERS is a comma-separated list of NAME=VALUE, or '-' for none.
# UNIT_BLACKBOXES names modules that stay boxes, one for each set of parameters.

set -euo pipefail

top=$1
parameters=$2
list=$3
sdc=$4
out=$5
threads=${SYNTH_THREADS:-3}
lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}/platforms/asap7/lib/NLDM

# Collect the slow-corner cells, then the macros
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    libs+=(--lib "$lib")
  done
done
for macro in fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  libs+=(--lib "$lib_dir/$macro.lib")
done

overrides=()
if [ "$parameters" != "-" ]; then
  IFS=, read -r -a pairs <<<"$parameters"
  for pair in "${pairs[@]}"; do
    overrides+=(-G "$pair")
  done
fi

boxes=()
for module in ${UNIT_BLACKBOXES:-}; do
  boxes+=(--blackbox "$module")
done
if [ ${#boxes[@]} -gt 0 ]; then
  boxes+=(--boxes-by-parameters)
fi

# Build the netlist with the stages that guide the equivalence checker. The
# SDC picks the port budget by DESIGN_NAME, as in the layout flow.
rm -rf "$out"
mkdir -p "$out"
echo "unit_synth: gatesyn on $top ($parameters), log in $out/synth.log"
status=0
DESIGN_NAME=$top gatesyn --run-record "$out/synth.run.json" --top "$top" "${overrides[@]}" "${boxes[@]}" "${libs[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity --threads "$threads" --stages "$out/stages" \
  --stat "$out/cells.txt" -o "$out/$top.v" -f "$list" >"$out/synth.log" 2>&1 || status=$?
if [ "$status" -ne 0 ] || [ ! -s "$out/$top.v" ]; then
  grep -e '^ERROR' -e '^Error' "$out/synth.log" || tail -20 "$out/synth.log"
  echo "unit_synth: FAILED, gatesyn exit code $status"
  exit 1
fi

# Write the RTL reference for the equivalence check
status=0
gatesyn ref --top "$top" "${overrides[@]}" "${boxes[@]}" "${libs[@]}" --findings "$out/ref.findings" \
  -o "$out/ref.v" -f "$list" >"$out/ref.log" 2>&1 || status=$?
if [ "$status" -ne 0 ] || [ ! -s "$out/ref.v" ]; then
  tail -20 "$out/ref.log"
  echo "unit_synth: FAILED, reference exit code $status"
  exit 1
fi

grep -i -e '^cells' -e '^area' -e 'Chip area' -e 'Number of cells' "$out/cells.txt" | head -4 || true
echo "unit_synth: netlist $out/$top.v"
