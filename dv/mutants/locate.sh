#!/usr/bin/env bash
# Find a mutant's line
# Usage: dv/mutants/locate.sh FILE LINE OLD
# Prints the number of the line whose text, without its indent, is OLD: LINE itself, else the
# only such line of the file, with a note on standard error that it moved. Runs of blanks
# compare as one, so a line that the formatter realigned is still found. Exits 1 when no
# line holds OLD and 3 when several do but LINE does not.
set -uo pipefail

file=${1:?usage: locate.sh FILE LINE OLD}
line=${2:?usage: locate.sh FILE LINE OLD}
old=${3:?usage: locate.sh FILE LINE OLD}

# List the lines that hold the old text
hits=$(OLD=$old awk '
  function squeeze(text) {
    sub(/^[ \t]+/, "", text)
    sub(/[ \t]+$/, "", text)
    gsub(/[ \t]+/, " ", text)
    return text
  }
  BEGIN { old = squeeze(ENVIRON["OLD"]) }
  squeeze($0) == old { print NR }
' "$file")
count=$(grep -c . <<<"$hits")

# Pick the row's own line, else the single other one
if grep -qx "$line" <<<"$hits"; then
  echo "$line"
elif ((count == 1)); then
  echo "$hits"
  echo "old text moved from line $line to line $hits of ${file##*/}" >&2
elif ((count == 0)); then
  echo "old text gone from ${file##*/}" >&2
  exit 1
else
  echo "old text not on line $line of ${file##*/} but on lines $(paste -sd, <<<"$hits"):" \
    "the row must name one of them" >&2
  exit 3
fi
