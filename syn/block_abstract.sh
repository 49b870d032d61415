#!/usr/bin/env bash
# Abstract of a hard block under a box name
# Usage: syn/block_abstract.sh BLOCK_ABSTRACTS MODULE BOX OUTPUT_STEM
# Writes OUTPUT_STEM.lef, OUTPUT_STEM_WC.lib and OUTPUT_STEM_BC.lib from the
# abstract of the block's layout, with the macro and cell renamed to BOX, and
# OUTPUT_STEM.gds from its final GDS for the merge of the whole block.
# BLOCK_GDS names that GDS (BLOCK_ABSTRACTS/6_final.gds by default). Set empty,
# for a block taken before its final stage, no GDS is written, and the merge of
# the whole block then fails on the empty box.
# BLOCK_OPEN_LAYERS (M7 by default) take their obstructions shape by shape from
# MODULE_detail.lef, and the other layers keep one obstruction over the block.

set -euo pipefail

results=$1
module=$2
box=$3
stem=$4
open_layers=${BLOCK_OPEN_LAYERS:-M7}
gds=${BLOCK_GDS-$results/6_final.gds}

# Check that the layout has its abstract for both corners
for file in "$results/$module.lef" "$results/${module}_detail.lef" \
  "$results/${module}_WC.lib" "$results/${module}_BC.lib" ${gds:+"$gds"}; do
  if [ ! -s "$file" ]; then
    echo "block_abstract: FAILED, missing $file"
    exit 1
  fi
done

# Take the open layers' obstructions from the detailed abstract
awk -v open_layers="$open_layers" -v detail="$results/${module}_detail.lef" '
  function is_open(name) { return (" " open_layers " ") ~ (" " name " ") }
  BEGIN {
    while ((getline line < detail) > 0) {
      if (line ~ /^  OBS/) { in_obs = 1; continue }
      if (in_obs && line ~ /^  END/) { in_obs = 0; continue }
      if (!in_obs) continue
      if (line ~ /^ *LAYER /) { split(line, field, /[ ;]+/); layer = field[3]; keep = is_open(layer) }
      if (keep) { kept = kept line "\n"; shapes += (line ~ /RECT|POLYGON/) }
    }
  }
  /^  OBS/ { in_obs = 1; print; printf "%s", kept; next }
  in_obs && /^  END/ { in_obs = 0; print; next }
  in_obs && /^ *LAYER / { split($0, field, /[ ;]+/); skip = is_open(field[3]) }
  in_obs && skip { next }
  { print }
  END { printf "block_abstract: %d shapes on %s\n", shapes, open_layers > "/dev/stderr" }
' "$results/$module.lef" | sed -E "s/\\b$module\\b/$box/g" >"$stem.lef"

# Rename the cell of the timing models
for corner in WC BC; do
  sed -E "s/\\b$module\\b/$box/g" "$results/${module}_$corner.lib" >"${stem}_$corner.lib"
done

# Copy the block's layout under the box name
rm -f "$stem.gds"
if [ -z "$gds" ]; then
  echo "block_abstract: $box from the layout of $module, without its GDS"
  exit 0
fi
if ! klayout -zz -r "$(dirname "$0")/block_gds.py" -rd in_gds="$gds" \
  -rd out_gds="$stem.gds" -rd box="$box"; then
  echo "block_abstract: FAILED, no layout of $box"
  exit 1
fi
echo "block_abstract: $box from the layout of $module"
