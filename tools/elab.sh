#!/usr/bin/env bash
# Synthesis lint of one file list
# Usage: tools/elab.sh TOP FILE_LIST MACRO_LIST OUTPUT_DIR

set -euo pipefail

top=$1
list=$2
macro_list=$3
out=$4
waivers=tools/elab_waivers.txt

mkdir -p "$out"
log=$out/lint.log
rm -f "$out/lint.run.json"

# Read the macro models as trusted black boxes, one module per file
macro_args=()
while read -r model; do
  [ -n "$model" ] || continue
  macro_args+=(--ours "$model" --blackbox "$(basename "$model" .sv)")
done <"$macro_list"

echo "elab: gatesyn lint of $top from $list with ${#macro_args[@]} macro arguments"
status=0
gatesyn --run-record "$out/lint.run.json" lint --top "$top" --rules chip --no-latches \
  --portable --lists "$out/" "${macro_args[@]}" -f "$list" >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "elab: FAILED, gatesyn exit code $status (record in $out/lint.run.json)"
  exit 1
fi

# Check that every warning is waived
patterns=$(grep -v -e '^#' -e '^[[:space:]]*$' "$waivers" || true)
if [ -n "$patterns" ]; then
  unwaived=$(grep '^Warning' "$log" | grep -v -F -e "$patterns" || true)
else
  unwaived=$(grep '^Warning' "$log" || true)
fi
if [ -n "$unwaived" ]; then
  echo "elab: FAILED, warnings not waived in $waivers:"
  echo "$unwaived"
  exit 1
fi

echo "elab: passed"
