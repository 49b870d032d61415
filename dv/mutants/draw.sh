#!/usr/bin/env bash
# Draw mutant lines from the RTL and pick a fault for each from a fixed operator list.
# Usage: dv/mutants/draw.sh COUNT SEED [FILE ...] >> dv/mutants/mutants.tsv
# With FILE arguments the lines are drawn from those files only (the units added since the
# last draw); without, from every RTL file. With DRAW_SINCE=REV only lines added or changed
# since REV, other than in white space, are drawn.
# Half of the rows are control lines and half data lines, in draw order.
# Columns of the output: file, line, class, old text, new text (tab separated).
set -euo pipefail
count=${1:?count}
seed=${2:?seed}
shift 2
cd "$(dirname "$0")/../.."
if (($# > 0)); then
  files=("$@")
else
  files=(rtl/pt_*.sv)
fi

# Operators, tried in order; the first one that matches the line is applied once
operators=(
  '=='   '!='
  '!='   '=='
  '&&'   '||'
  '||'   '&&'
  '<='   '>'
  '>='   '<'
  '+ 1'  '- 1'
  '- 1'  '+ 1'
  "1'b1" "1'b0"
  "1'b0" "1'b1"
  ' & '  ' | '
  ' | '  ' & '
  '~'    ''
  '!'    ''
)

# List candidate lines: logic statements only, no comments, assertions, checking code outside
# synthesis or declarations
candidates() {
  local file
  for file in "${files[@]}"; do
    [[ $file == rtl/pt_pkg.sv ]] && continue
    awk -v f="$file" '
      /^\s*\/\// { next }
      /^\s*`ifndef SYNTHESIS/ { in_check = 1; next }
      in_check { if ($0 ~ /^\s*`endif/) in_check = 0; next }
      in_assert { if ($0 ~ /;\s*$/) in_assert = 0; next }
      /assert|assume|cover/ { if ($0 !~ /;\s*$/) in_assert = 1; next }
      /assert|assume|cover|\|->|\|=>|\$error|\$fatal|i_rst_n|localparam|parameter|^\s*(input|output|logic|typedef|import)/ { next }
      /(==|!=|&&|\|\||<=|>=|\+ 1|- 1|1.b[01]| & | \| |~|!)/ { print f "\t" NR }
    ' "$file"
  done
}

# Classify: a line inside an if/case condition or an enable/valid/ready expression is control
classify() {
  local text=$1
  if [[ $text =~ (if|case|valid|ready|_en|state|busy|full|empty|hit|stall|grant|req) ]]; then
    echo control
  else
    echo data
  fi
}

# A nonblocking assignment, also to a struct field, after a case label or after an if or
# else on the same line
nonblocking="^[[:space:]]*([^:?]*:[[:space:]]+)?((end[[:space:]]+)?else[[:space:]]+)?(if[[:space:]]*\\(.*\\)[[:space:]]*)?[A-Za-z_][A-Za-z0-9_]*(\\[[^]]*\\])*(\\.[A-Za-z_][A-Za-z0-9_]*(\\[[^]]*\\])*)*[[:space:]]*<="

# Keep the lines added or changed since DRAW_SINCE, when it is set
changed_only() {
  if [[ -z ${DRAW_SINCE:-} ]]; then
    cat
    return
  fi
  awk -F'\t' -v list=<(git diff -U0 -w "$DRAW_SINCE" -- "${files[@]}" | awk '
      /^\+\+\+ / { file = substr($2, 3) }
      /^@@/ {
        split($3, range, ",")
        start = substr(range[1], 2)
        length_ = (2 in range) ? range[2] : 1
        for (i = 0; i < length_; i++) print file "\t" start + i
      }') '
    BEGIN { while ((getline entry < list) > 0) changed[entry] = 1 }
    ($1 "\t" $2) in changed
  '
}

quota=$((count / 2))
controls=0
datas=0
candidates | changed_only | shuf --random-source=<(yes "$seed") |
while IFS=$'\t' read -r file line; do
  ((controls >= quota && datas >= count - quota)) && break
  text=$(sed -n "${line}p" "$file")
  class=$(classify "$text")
  if [[ $class == control ]]; then
    ((controls < quota)) || continue
  else
    ((datas < count - quota)) || continue
  fi
  for ((i = 0; i < ${#operators[@]}; i += 2)); do
    old=${operators[i]}
    new=${operators[i + 1]}
    if [[ $text == *"$old"* ]]; then
      # Mutate the first occurrence only, skipping '<=' used as a nonblocking assignment
      if [[ $old == '<=' && $text =~ $nonblocking ]]; then
        continue
      fi
      mutated=${text/"$old"/"$new"}
      printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$class" \
        "$(echo "$text" | sed 's/^[[:space:]]*//')" "$(echo "$mutated" | sed 's/^[[:space:]]*//')"
      if [[ $class == control ]]; then
        controls=$((controls + 1))
      else
        datas=$((datas + 1))
      fi
      break
    fi
  done
done
