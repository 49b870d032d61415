#!/usr/bin/env bash
# Equivalence proof of one mutant against the original module
# Usage: dv/mutants/prove.sh ID   (for example M29)
# The mutant is applied to a copy of its file in build/mutants/prove/ID, never to rtl/.
# Both designs are read with the packages of rtl/pt_llc.f, the module of the row's file is
# the top, and the open equivalence checker compares them partition by partition with the
# registers matched by name. Exit 0 only when every partition is proved equal.
set -uo pipefail

id=${1:?usage: prove.sh ID}
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work="$root/build/mutants/prove/$id"
jobs=${PROVE_JOBS:-4}

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z "$row" ]]; then
  echo "error: no mutant $id in dv/mutants/mutants.tsv"
  exit 2
fi
IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
top=$(basename "$file" .sv)

# Apply the fault to a copy of the file, on its line or the nearest line holding the old text
rm -rf "$work"
mkdir -p "$work/gate"
cp "$root/$file" "$work/gate/$top.sv"
target=$(awk -v want="$old" -v near="$line" '
  { text = $0; sub(/^[ \t]+/, "", text) }
  text == want { d = NR - near; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
  END { print best }' "$work/gate/$top.sv")
if [[ -z "$target" ]]; then
  echo "$id: line gone"
  exit 2
fi
OLD="$old" NEW="$new" perl -i -pe 'if ($. == '"$target"') { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' \
  "$work/gate/$top.sv"
if cmp -s "$root/$file" "$work/gate/$top.sv"; then
  echo "$id: the fault did not apply"
  exit 2
fi
diff "$root/$file" "$work/gate/$top.sv" >"$work/fault.diff"
echo "$id: fault on line $target of $file"

# Read the packages the module needs, in file-list order
packages=()
while read -r entry; do
  [[ $entry == *_pkg.sv ]] && packages+=("$root/$entry")
done <"$root/rtl/pt_llc.f"

# Write the proof setup
cat >"$work/$id.eqy" <<SETUP
[options]
splitnets on

[gold]
read_slang --top $top ${packages[*]} $root/$file
prep -top $top
memory_map

[gate]
read_slang --top $top ${packages[*]} $work/gate/$top.sv
prep -top $top
memory_map

[strategy sat]
use sat
depth 5
SETUP

# Run the proof
echo "$id: proving $top with the fault equal to the original"
cd "$work" || exit 2
if eqy -f -j "$jobs" "$id.eqy" >"$work/eqy.log" 2>&1; then
  grep -E "Successfully proved|partitions" "$work/eqy.log" | tail -n 3
  echo "$id: equivalent"
  exit 0
fi
tail -n 20 "$work/eqy.log"
echo "$id: not proved equivalent"
exit 1
