#!/usr/bin/env bash
# Abstract of a hard block under a box name
# Usage: syn/block_abstract.sh BLOCK_RESULTS MODULE BOX OUTPUT_STEM
# Writes OUTPUT_STEM.lef, OUTPUT_STEM_WC.lib and OUTPUT_STEM_BC.lib from the
# abstract of the block's layout, with the macro and cell renamed to BOX.

set -euo pipefail

results=$1
module=$2
box=$3
stem=$4

# Check that the layout has its abstract for both corners
for file in "$results/$module.lef" "$results/${module}_WC.lib" "$results/${module}_BC.lib"; do
  if [ ! -s "$file" ]; then
    echo "block_abstract: FAILED, missing $file"
    exit 1
  fi
done

# Rename the macro and the cell
sed -E "s/\\b$module\\b/$box/g" "$results/$module.lef" >"$stem.lef"
for corner in WC BC; do
  sed -E "s/\\b$module\\b/$box/g" "$results/${module}_$corner.lib" >"${stem}_$corner.lib"
done
echo "block_abstract: $box from the layout of $module"
