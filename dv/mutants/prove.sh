#!/usr/bin/env bash
# Equivalence proof of one mutant against the original module
# Usage: dv/mutants/prove.sh ID   (for example M31, a row whose test is "prove sby")
# The fault is applied to a copy in build/mutants/prove/ID, never to rtl/. The original and the
# mutated module are proved equivalent from reset with SymbiYosys. Exit 0 only when the proof
# passes.
set -uo pipefail

id=${1:?usage: prove.sh ID}
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work="$root/build/mutants/prove/$id"
limit=${PROVE_TIMEOUT:-3600}

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z "$row" ]]; then
  echo "error: no mutant $id in dv/mutants/mutants.tsv"
  exit 2
fi
IFS=$'\t' read -r _ _ _ file line old new test <<<"$row"
top=$(basename "$file" .sv)
if [[ $test != "prove sby" ]]; then
  echo "error: $id is not marked as proved (its test is $test)"
  exit 2
fi

# Apply the fault to a copy of the file
rm -rf "$work"
mkdir -p "$work/gate"
target=$("$root/dv/mutants/locate.sh" "$root/$file" "$line" "$old") || exit 2

# Key the proof by what it reads: the row, this script, the row's miter, every package and the
# files of the module and of each module instantiated below it
key_files=("$root/dv/mutants/prove.sh" "$root"/rtl/*_pkg.sv)
[[ -f "$root/dv/mutants/miters/$id.sv" ]] && key_files+=("$root/dv/mutants/miters/$id.sv")
pending=("$root/$file")
declare -A seen=()
while ((${#pending[@]} > 0)); do
  source_file=${pending[0]}
  pending=("${pending[@]:1}")
  [[ -n "${seen[$source_file]+x}" ]] && continue
  seen[$source_file]=1
  key_files+=("$source_file")
  for module in $(grep -oE '^\s*pt_[a-z0-9_]+\s+(#\(|u_[a-z0-9_]+\s*\()' "$source_file" |
      awk '{ print $1 }' | sort -u); do
    if [[ ! -f "$root/rtl/$module.sv" ]]; then
      echo "$id: no file for the instantiated module $module"
      exit 2
    fi
    pending+=("$root/rtl/$module.sv")
  done
done
key=$({ printf '%s\t%s\t%s\t%s\n' "$file" "$old" "$new" "$test"
  for key_file in "${key_files[@]}"; do
    printf '%s\n' "${key_file#"$root"/}"
    cat "$key_file"
  done; } | sha256sum | cut -c1-16)
echo "$id: proof key $key over ${#key_files[@]} files"

# Reuse the recorded proof while its key stands, unless MUTANT_REPROVE=1
records="$root/dv/mutants/proofs.tsv"
if [[ ${MUTANT_REPROVE:-0} != 1 ]] && [[ -f $records ]] &&
    awk -F'\t' -v id="$id" -v key="$key" '$1 == id && $2 == key { found = 1 } END { exit !found }' \
      "$records"; then
  echo "$id: equivalent, by the recorded proof of key $key in dv/mutants/proofs.tsv (the files it read are unchanged)"
  exit 0
fi
cp "$root/$file" "$work/gate/$top.sv"
NEW="$new" perl -i -pe 'if ($. == '"$target"') { s/^(\s*).*$/$1$ENV{NEW}/ }' \
  "$work/gate/$top.sv"
if cmp -s "$root/$file" "$work/gate/$top.sv"; then
  echo "$id: the fault did not apply"
  exit 2
fi
diff "$root/$file" "$work/gate/$top.sv" >"$work/fault.diff"
echo "$id: fault on line $target of $file"
cd "$work" || exit 2

# Read the shipped file list from the work folder
sed -E "s#(^|[+=])rtl/#\1$root/rtl/#" "$root/rtl/pt_llc.f" >files.f

# Rename the mutated module, so that both read into one design
sed -i -E "s/^module $top\b/module ${top}_mutant/" "gate/$top.sv"

# A row with a miter of its own in miters/, which asserts the invariant that makes the proof
# inductive, is proved by induction on that miter. The RTL is read as synthesis reads it,
# without the checking code inside ifndef SYNTHESIS.
miter="$root/dv/mutants/miters/$id.sv"
if [[ -f $miter ]]; then
  cp "$miter" "$id.sv"
  cat >"$id.sby" <<SETUP
[options]
mode prove
depth 2
timeout $limit

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -f files.f gate/$top.sv $id.sv --top ${id}_miter
prep -top ${id}_miter

[files]
$work/files.f
$work/gate
$work/$id.sv
SETUP
  sby -f "$id.sby" >sby.log 2>&1
  status=$?
  grep -E "summary|DONE" sby.log | sed "s/^/$id: /"
  if ((status == 0)) && grep -q "DONE (PASS" sby.log; then
    echo "$id: equivalent from reset, by induction on miters/$id.sv"
    printf 'record: %s\t%s\n' "$id" "$key"
    exit 0
  fi
  echo "$id: not proved equivalent (log build/mutants/prove/$id/sby.log)"
  exit 1
fi

# Build the miter of the two modules, inputs shared and every output compared. Simulate the
# first cycle with reset asserted and keep its state as the initial state.
yosys -q -l reset.log -p "read_slang -D SYNTHESIS --top $top --top ${top}_mutant \
  -f files.f gate/$top.sv; proc; miter -equiv -flatten -make_assert $top ${top}_mutant miter;
  hierarchy -top miter; sim -clock in_i_clk -resetn in_i_rst_n -rstlen 1 -n 1 -w miter;
  write_rtlil reset.il" >/dev/null 2>&1 || { echo "$id: the miter does not build (reset.log)"; exit 2; }

# List the flops that reset leaves undefined, with their widths
awk '/attribute \\init/ { init = $3; next }
  /^  attribute/ { next }
  /^  wire/ && init ~ /x/ && $NF ~ /^\\gold\./ { print substr($NF, 7), ($2 == "width" ? $3 : 1) }
  { init = "" }' reset.il >free.txt
echo "$id: $(wc -l <free.txt) flops without a reset value start equal and free in both copies"

# List the miter's inputs but the clock
awk '/^  wire .*input/ && $NF != "\\in_i_clk" { print substr($NF, 2), ($2 == "width" ? $3 : 1) }' \
  reset.il >inputs.txt

# Cut the undefined flops and feed both copies the same free value in the first cycle
{
  echo "module mutant_miter ("
  awk '{ printf "  input logic [%d:0] init_%d,\n", $2 - 1, NR }' free.txt
  awk '{ printf "  input logic [%d:0] %s,\n", $2 - 1, $1 }' inputs.txt
  echo "  input logic clock"
  echo ");"
  echo "  logic started = 1'b0;"
  echo "  always_ff @(posedge clock) started <= 1'b1;"
  awk '{ printf "  logic [%d:0] gold_%d, gate_%d;\n", $2 - 1, NR, NR }' free.txt
  echo "  miter u_miter ("
  awk '{ for (c = 0; c < 2; c++) {
           copy = c ? "gate" : "gold"
           printf "    .\\%s.%s (%s_%d),\n", copy, $1, copy, NR
           printf "    .\\%s.%s.i (started ? %s_%d : init_%d),\n", copy, $1, copy, NR, NR } }' free.txt
  awk '{ printf "    .%s(%s),\n", $1, $1 }' inputs.txt
  echo "    .in_i_clk(clock)"
  echo "  );"
  echo "endmodule"
} >miter_top.sv
cuts=$(awk '{ printf "w:gold.%s w:gate.%s ", $1, $1 }' free.txt)

# Merge the flops that stay equal, then prove the miter's assertion in every cycle
cat >"$id.sby" <<SETUP
[options]
mode prove
timeout $limit

[engines]
abc scorr -F 2; pdr

[script]
read_rtlil reset.il
${cuts:+expose -cut $cuts}
read_slang miter_top.sv
prep -top mutant_miter

[files]
$work/reset.il
$work/miter_top.sv
SETUP
sby -f "$id.sby" >sby.log 2>&1
status=$?
grep -E "summary|DONE" sby.log | sed "s/^/$id: /"
if ((status == 0)) && grep -q "DONE (PASS" sby.log; then
  echo "$id: equivalent from reset"
  printf 'record: %s\t%s\n' "$id" "$key"
  exit 0
fi
echo "$id: not proved equivalent (log build/mutants/prove/$id/sby.log)"
exit 1
