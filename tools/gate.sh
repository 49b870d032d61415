#!/usr/bin/env bash
# Gate-level tests of the synthesized netlist
# Usage: tools/gate.sh NETLIST OUTPUT_DIR TEST
# The netlist leaves reset from unknown state in poppy, four-state, and then
# runs one top-level test in the C++ testbench, built by poppy verilate
# (GATE_VERILATE), because Verilator took over 7 GB on the million-cell netlist.

set -euo pipefail

netlist=$1
out=$2
test=$3
lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts}/platforms/asap7/lib/NLDM
threads=${GATE_THREADS:-3}

if [ ! -s "$netlist" ]; then
  echo "gate: FAILED, no netlist at $netlist (run make synth first)"
  exit 1
fi
mkdir -p "$out"

# Write models of the cells without delays
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    libs+=(--lib "$lib")
  done
done
echo "gate: gatesyn cell models in $out/cells.v"
gatesyn models "${libs[@]}" -o "$out/cells.v" >"$out/models.log" 2>&1 || {
  tail -5 "$out/models.log"
  echo "gate: FAILED, no cell models"
  exit 1
}

# List the packages, cell and macro models and the netlist
list=$out/pt_llc_gate.f
grep '_pkg\.sv$' rtl/pt_llc.f >"$list"
echo "$out/cells.v" >>"$list"
cat rtl/pt_llc_macros.f >>"$list"
echo "$netlist" >>"$list"

# Leave reset from unknown state, four-state
echo "gate: poppy four-state reset of $netlist, log in $out/reset_x.log"
start=$SECONDS
status=0
poppy sim --threads "$threads" -f "$list" dv/gate/tb_reset_x.sv --top tb_reset_x -nospecify \
  >"$out/reset_x.log" 2>&1 || status=$?
grep '^tb_reset_x' "$out/reset_x.log" | tail -20 || true
echo "gate: reset check ended in $((SECONDS - start)) s with exit code $status"
if [ "$status" -ne 0 ] || ! grep -q '^tb_reset_x: passed' "$out/reset_x.log"; then
  tail -5 "$out/reset_x.log"
  echo "gate: FAILED, reset check"
  exit 1
fi

# Run one top-level test on the netlist, with the audit stand-in
test_list=$out/pt_llc_gate_test.f
cat "$list" >"$test_list"
echo dv/gate/pt_gate_audit.sv >>"$test_list"
# Run the seeds of GATE_SEEDS (1 by default)
: >"$out/testlist"
for seed in ${GATE_SEEDS:-1}; do
  echo "$test $seed" >>"$out/testlist"
done
echo "gate: top-level test $test on the netlist, built with ${GATE_VERILATE:-poppy verilate}"
start=$SECONDS
status=0
# Leave out the top's cover points, which name RTL instances that the netlist
# lacks, as the runner leaves out the credit checker
verilate=$out/verilate.sh
cat >"$verilate" <<VERILATE
#!/usr/bin/env bash
args=()
for arg in "\$@"; do
  [ "\$arg" = dv/tb/pt_cover_top.sv ] || args+=("\$arg")
done
exec ${GATE_VERILATE:-poppy verilate} "\${args[@]}"
VERILATE
chmod +x "$verilate"

# The Makefile exports the job slots of make test, but this target never makes
# them, and a build that waits for a slot in an empty folder waits for ever. The
# gate-level test runs alone, so it takes no slot.
JOB_SLOTS= DV_VERILATE="$verilate" DV_FILELIST=$test_list DV_TESTLIST=$out/testlist \
  DV_WORK=$out/dv DV_JOBS=$threads DV_TIMEOUT=${GATE_TIMEOUT:-3600} \
  ./dv/run_tests.sh || status=$?
echo "gate: top-level test ended in $((SECONDS - start)) s with exit code $status"
if [ "$status" -ne 0 ]; then
  echo "gate: FAILED, top-level test $test"
  exit 1
fi
echo "gate: passed"
