#!/usr/bin/env bash
# Formal proofs
# Usage: dv/formal/run.sh [NAME ...]   (no name runs every dv/formal/*.sby)
# Settings: FORMAL_JOBS proofs at a time (2), FORMAL_TIMEOUT seconds per proof (300).
# The tasks of one proof run one after another. Each proof's line gives its wall time and the
# CPU time of every process it ran (user plus system).
# A proof passes only when SymbiYosys ends with PASS; a failure, an error, an unknown
# result or a time-out fails the run, and the summary names each proof with its result.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
work="$root/build/formal"
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-300}
export TMPDIR=/tmp

cd "$root" || exit 2
mkdir -p "$work"

# Pick the proofs
if (($# > 0)); then
  names=("$@")
else
  names=()
  for file in dv/formal/*.sby; do
    names+=("$(basename "$file" .sby)")
  done
fi
for name in "${names[@]}"; do
  if [[ ! -f dv/formal/$name.sby ]]; then
    echo "formal: no proof dv/formal/$name.sby"
    exit 2
  fi
done

# Run one proof and record its result
run_one() {
  local name=$1 start status result cpu
  start=$(date +%s)
  rm -f "$work/$name.result" "$work/$name.cpu"
  rm -rf "$work/$name" "$work/${name}_"*
  (cd dv/formal && /usr/bin/time -f '%U %S' -o "$work/$name.cpu" \
    timeout --kill-after=10 "$limit" sby -f --sequential --prefix "$work/$name" "$name.sby") \
    >"$work/$name.log" 2>&1
  status=$?
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { printf "%.0f", $1 + $2 }' "$work/$name.cpu" 2>/dev/null)
  cpu=${cpu:-?}
  # Take the first result that is not a pass, over every task of the file
  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$work/$name.log" |
    sort -u | awk '$1 != "PASS" { bad = $1 } END { print (bad != "" ? bad : (NR ? "PASS" : "")) }')
  if ((status == 124 || status == 137)); then
    result=TIMEOUT
  elif [[ -z $result ]]; then
    result=ERROR
  elif ((status != 0)) && [[ $result == PASS ]]; then
    result=ERROR
  fi
  echo "$name $result $(($(date +%s) - start)) $cpu" >"$work/$name.result"
  echo "formal: $name $result in $(($(date +%s) - start)) s, CPU $cpu s"
}
export -f run_one
export work limit

echo "formal: ${#names[@]} proofs, $jobs at a time, ${limit} s limit each"
printf '%s\n' "${names[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# Summarize
failed=0
echo "formal: summary"
for name in "${names[@]}"; do
  if [[ -f $work/$name.result ]]; then
    read -r _ result seconds cpu <"$work/$name.result"
  else
    result=ERROR
    seconds=0
    cpu=?
  fi
  printf '  %-24s %-8s %5s s  CPU %5s s\n' "$name" "$result" "$seconds" "$cpu"
  if [[ $result != PASS ]]; then
    failed=$((failed + 1))
    echo "    log: build/formal/$name.log"
  fi
done
if ((failed > 0)); then
  echo "formal: $failed of ${#names[@]} proofs did not pass"
  exit 1
fi
echo "formal: all ${#names[@]} proofs passed"
