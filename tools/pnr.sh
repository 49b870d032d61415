#!/usr/bin/env bash
# Layout of the units of a layout list
# Usage: tools/pnr.sh LAYOUT_LIST OUTPUT_DIR [NAME..]
# PNR_JOBS layouts run at once (1 by default), each on NUM_CORES cores (3).
# PNR_AREA_PER_PERIOD (20 by default) is the percent of cell area that one
# percent of the period is worth to the timing repair.
# A layout that names blocks takes their finished layouts as hard macros.

set -euo pipefail

list=$1
out=$2
shift 2
root=$(pwd)
jobs=${PNR_JOBS:-1}
export NUM_CORES=${NUM_CORES:-3}

# Let the repair spend area on speed. At its default price it stopped on the
# slice with setup failing and most of the core empty. The flow does not read
# the variable, so a hook sets the price at the start of every step that
# repairs timing.
export PNR_AREA_PER_PERIOD=${PNR_AREA_PER_PERIOD:-20}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FAILED, FLOW_HOME must name the OpenROAD flow scripts"
  exit 1
fi

# Run one layout: synthesis, the stock flow under laypnr, report check, equivalence
run_one() {
  set -o pipefail
  local name=$1 top=$2 parameters=$3 utilization=$4 blocks=${5:--}
  local dir=$root/$out/$name
  local start=$SECONDS
  mkdir -p "$dir"
  rm -f "$dir/check.txt" "$dir/equiv.txt"
  echo "pnr: $name ($top, $parameters) started, log in $out/$name/flow.log"

  # Write the abstracts of the hard blocks from their finished layouts, or
  # from the stage that PNR_BLOCK_STAGE names (4_cts, say) into a folder of
  # their own, so that an abstract of an unfinished block is never taken for
  # that of the finished one
  local block block_top block_utilization block_flow block_results block_abstracts
  local block_stage=${PNR_BLOCK_STAGE:-6_final}
  local box_modules=()
  local obs_jobs=()
  local block_dirs=()
  local block_gds=()
  if [ "$blocks" != "-" ]; then
    for block in ${blocks//,/ }; do
      read -r block_top block_utilization < <(awk -v n="$block" '$1 == n { print $2, $4 }' "$list")
      block_flow=$root/$out/$block/flow
      block_results=$block_flow/results/asap7/$block/base
      block_abstracts=$block_results
      if [ "$block_stage" != 6_final ]; then
        block_abstracts=$root/$out/$block/abstract_$block_stage
        mkdir -p "$block_abstracts"
        echo "pnr: $name takes $block at its stage $block_stage, without its final layout"
      fi
      if [ -z "$block_top" ] || [ ! -f "$block_results/$block_stage.odb" ]; then
        echo "pnr: $name FAILED, block $block has no $block_stage layout in $out/$block"
        return 1
      fi
      if [ ! -f "$block_abstracts/$block_top.lef" ] || [ ! -f "$block_abstracts/${block_top}_WC.lib" ] ||
        [ ! -f "$block_abstracts/${block_top}_BC.lib" ]; then
        # Write the timing model of each corner in a laypnr run of its own, at once
        echo "pnr: $name writes the abstract of $block"
        local corner model_jobs=() model_failed=0
        rm -f "$block_abstracts/$block_top.lef" "$block_abstracts/${block_top}_"{WC,BC}.lib
        for corner in WC BC; do
          (cd "$block_flow" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
            OPENROAD_EXE="$(command -v laypnr)" NUM_CORES=1 LAYOUT_TOP="$block_top" LAYOUT_NAME="$block" \
            LAYOUT_UTILIZATION="$block_utilization" \
            LAYOUT_NETLIST="$root/$out/$block/synth/$block_top.v" MODEL_CORNER=$corner \
            MODEL_STAGE="$block_stage" MODEL_DIR="$block_abstracts" \
            MODEL_LEF="$([ $corner = WC ] && echo 1)" RUN_SCRIPT="$root/syn/block_model.tcl" \
            RUN_LOG_NAME_STEM="block_model_$corner" run) >"$dir/abstract_${block}_$corner.log" 2>&1 &
          model_jobs+=($!)
        done
        for job in "${model_jobs[@]}"; do
          wait "$job" || model_failed=1
        done
        for corner in WC BC; do
          if ! grep -q '^block_model: done' "$dir/abstract_${block}_$corner.log"; then
            tail -5 "$dir/abstract_${block}_$corner.log"
            model_failed=1
          fi
        done
        if [ "$model_failed" -ne 0 ] || [ ! -f "$block_abstracts/$block_top.lef" ]; then
          echo "pnr: $name FAILED, no abstract of $block"
          return 1
        fi
      fi
      # Write the block's obstructions shape by shape while synthesis runs
      if [ ! -s "$block_abstracts/${block_top}_detail.lef" ]; then
        echo "pnr: $name writes the detailed obstructions of $block"
        BLOCK_ODB="$block_results/$block_stage.odb" BLOCK_LEF="$block_abstracts/${block_top}_detail.lef" \
          laypnr -exit -no_init -threads "$NUM_CORES" "$root/syn/block_obs.tcl" \
          >"$dir/obs_$block.log" 2>&1 &
        obs_jobs+=($!)
      fi
      box_modules+=("$block_top")
      block_dirs+=("$block_abstracts")
      if [ "$block_stage" = 6_final ]; then
        block_gds+=("$block_results/6_final.gds")
      else
        block_gds+=("")
      fi
    done
  fi

  # Keep a netlist that is newer than the RTL, the SDC and the synthesis
  # scripts and has the same boxes, so that a hierarchical layout's synthesis
  # can run while its blocks are still being laid out
  local netlist=$dir/synth/$top.v reuse=0
  if [ -s "$netlist" ] && [ -f "$dir/synth/boxes.txt" ] &&
    [ "$(cat "$dir/synth/boxes.txt")" = "${box_modules[*]} $parameters" ] &&
    [ -z "$(find rtl syn/pt_llc.sdc tools/unit_synth.sh tools/synth.tcl -newer "$netlist" -type f | head -1)" ]; then
    reuse=1
    echo "pnr: $name keeps its synthesis, netlist newer than the RTL"
  fi
  if [ "$reuse" -eq 0 ]; then
    if ! UNIT_BLACKBOXES="${box_modules[*]}" tools/unit_synth.sh "$top" "$parameters" rtl/pt_llc.f \
      syn/pt_llc.sdc "$dir/synth" >"$dir/synth.out" 2>&1; then
      tail -5 "$dir/synth.out"
      echo "pnr: $name FAILED in synthesis"
      return 1
    fi
    echo "${box_modules[*]} $parameters" >"$dir/synth/boxes.txt"
  fi

  # Wait for the detailed obstructions
  local job
  for job in "${obs_jobs[@]}"; do
    if ! wait "$job"; then
      echo "pnr: $name FAILED, the detailed obstructions of a block were not written"
      return 1
    fi
  done

  # Give each box of the netlist a copy of its block's abstract under the box's name
  local stems=() box module index
  if [ ${#box_modules[@]} -gt 0 ]; then
    rm -rf "$dir/blocks"
    mkdir -p "$dir/blocks"
    for box in $(grep -o -E '^\s*module\s+[A-Za-z0-9_$]+' "$dir/synth/ref.v.boxes" | awk '{ print $2 }'); do
      for index in "${!box_modules[@]}"; do
        module=${box_modules[$index]}
        if [ "$box" = "$module" ] || [[ $box == "${module}__"* ]]; then
          BLOCK_GDS="${block_gds[$index]}" \
            syn/block_abstract.sh "${block_dirs[$index]}" "$module" "$box" "$dir/blocks/$box"
          stems+=("$dir/blocks/$box")
        fi
      done
    done
    if [ ${#stems[@]} -eq 0 ]; then
      echo "pnr: $name FAILED, the netlist has no box of ${box_modules[*]}"
      return 1
    fi
  fi

  # Set the repair's price at the start of each step that repairs timing. The
  # price is kept in the database, so global placement has it from the
  # floorplan and its hook is left to the layout configuration.
  local hooks=() step
  for step in FLOORPLAN RESIZE REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE; do
    hooks+=("PRE_${step}_TCL=$root/tools/pnr_price.tcl")
  done

  # Repair hold on the routed wires of a layout with hard blocks, whose inputs
  # need the most hold
  if [ ${#stems[@]} -gt 0 ]; then
    hooks+=("POST_DETAIL_ROUTE_TCL=$root/tools/pnr_routed_hold.tcl"
      "PNR_HOLD_MARGIN=$(awk '$2 == "HOLD_SLACK_MARGIN" { print $4 }' syn/config.mk)")
  fi

  rm -rf "$dir/flow"
  mkdir -p "$dir/flow"
  local status=0
  (cd "$dir/flow" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    OPENROAD_EXE="$(command -v laypnr)" LAYOUT_TOP="$top" LAYOUT_NAME="$name" LAYOUT_UTILIZATION="$utilization" \
    LAYOUT_NETLIST="$dir/synth/$top.v" LAYOUT_BLOCKS="${stems[*]}" "${hooks[@]}") \
    >"$dir/flow.log" 2>&1 || status=$?
  echo "pnr: $name flow ended with exit code $status after $(((SECONDS - start) / 60)) min"
  if [ "$status" -ne 0 ]; then
    grep -e '^\[ERROR' -e '^Error' "$dir/flow.log" | head -5 || tail -5 "$dir/flow.log"
    return 1
  fi

  local result=0
  syn/check_layout.sh "$name" "$dir/flow" | tee "$dir/check.txt" || result=1
  tools/equiv.sh "$top" "$dir/synth" "$dir/flow/results/asap7/$name/base/6_final.v" \
    "$dir/equiv" | tee "$dir/equiv.txt" || result=1
  return $result
}

# Pick the named layouts, or all
selected=()
while read -r name top parameters utilization blocks; do
  case $name in '#'* | '') continue ;; esac
  if [ $# -eq 0 ] || [[ " $* " == *" $name "* ]]; then
    selected+=("$name $top $parameters $utilization ${blocks:--}")
  fi
done <"$list"
if [ ${#selected[@]} -eq 0 ]; then
  echo "pnr: FAILED, no layout of $list is named by: $*"
  exit 1
fi

# Run them, PNR_JOBS at a time
export -f run_one
export root out list
failed=0
printf '%s\n' "${selected[@]}" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ || failed=1
if [ "$failed" -ne 0 ]; then
  echo "pnr: FAILED, see the lines above"
  exit 1
fi
echo "pnr: passed, ${#selected[@]} layouts"
