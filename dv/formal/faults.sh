#!/usr/bin/env bash
# Planted faults of the proofs
# Usage: dv/formal/faults.sh [ID ...]   (no ID runs every row of dv/formal/faults.tsv)
# Settings: FORMAL_TIMEOUT seconds per fault (300).
# Each fault is applied to a copy of rtl/ and dv/formal/ in build/formal/faults/ID, never to
# rtl/, and the row's proof runs on the copy. A fault is caught when a task of its proof fails
# an assertion and no task ends in an error or a time-out. The script exits non-zero unless
# every fault run is caught.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/formal/faults.tsv"
work="$root/build/formal/faults"
limit=${FORMAL_TIMEOUT:-300}
export TMPDIR=/tmp

cd "$root" || exit 2
mkdir -p "$work"

# Pick the rows
if (($# > 0)); then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' '!/^#/ && NF { print $1 }' "$table")
fi

# Run one fault and print its verdict
run_fault() {
  local id=$1 row proof file line old new copy target start status tasks verdict
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [[ -z $row ]]; then
    echo "faults: $id error: no row in dv/formal/faults.tsv"
    return 1
  fi
  IFS=$'\t' read -r _ proof file line old new <<<"$row"
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r rtl "$copy/rtl"
  cp -r dv/formal "$copy/dv/formal"

  # Apply the fault to the copy
  if ! target=$(dv/mutants/locate.sh "$copy/$file" "$line" "$old"); then
    echo "faults: $id error: its line is not in $file"
    return 1
  fi
  NEW="$new" perl -i -pe 'if ($. == '"$target"') { s/^(\s*).*$/$1$ENV{NEW}/ }' "$copy/$file"
  if cmp -s "$file" "$copy/$file"; then
    echo "faults: $id error: the fault did not apply"
    return 1
  fi
  diff "$file" "$copy/$file" >"$copy/fault.diff"
  echo "faults: $id on line $target of $file, proof $proof"

  # Run the proof on the copy
  start=$(date +%s)
  (cd "$copy/dv/formal" && timeout --kill-after=10 "$limit" sby -f --sequential --prefix \
    "$copy/$proof" "$proof.sby") >"$copy/$proof.log" 2>&1
  status=$?
  tasks=$(awk -v prefix="[$copy/${proof}_" '
    index($0, prefix) {
      task = substr($0, index($0, prefix) + length(prefix))
      sub(/\].*/, "", task)
    }
    / summary: +failed assertion / {
      name = $0
      sub(/.* failed assertion [^.]*\./, "", name)
      step = name
      sub(/ .*/, "", name)
      sub(/.* step /, "", step)
      failed[task] = failed[task] (failed[task] != "" ? "; " : "") name " at step " step
    }
    /\] DONE \(/ {
      result = $0
      sub(/.*DONE \(/, "", result)
      sub(/,.*/, "", result)
      line = task " " result (failed[task] != "" ? " (" failed[task] ")" : "")
      list = list (list != "" ? ", " : "") line
    }
    END { print list }
  ' "$copy/$proof.log")
  if ((status == 124 || status == 137)); then
    verdict=time-out
  elif [[ -z $tasks ]] || grep -qE ' (ERROR|UNKNOWN|TIMEOUT)' <<<" ${tasks//,/ }"; then
    verdict=error
  elif grep -q ' FAIL' <<<" $tasks"; then
    verdict=caught
  else
    verdict=missed
  fi
  echo "faults: $id $verdict in $(($(date +%s) - start)) s: ${tasks:-no task finished}"
  echo "$id $verdict" >"$copy/result"
  [[ $verdict == caught ]]
}

echo "faults: ${#ids[@]} faults, ${limit} s limit each"
failed=0
for id in "${ids[@]}"; do
  run_fault "$id" || failed=$((failed + 1))
done
if ((failed > 0)); then
  echo "faults: $failed of ${#ids[@]} faults were not caught"
  exit 1
fi
echo "faults: all ${#ids[@]} faults caught"
