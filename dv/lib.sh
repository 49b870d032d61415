# Shared steps of the test runners
# Sourced by dv/run_tests.sh, dv/four_state/run.sh, dv/run_unit.sh and dv/mutants/run.sh. A test
# list has one run a line: test name, seed and extra arguments, with blank lines and # comments
# skipped.

# Load known failures into known_reason, keyed by test name and seed ("rand_s4 3", or
# "rand_s4 *" for every seed). A name ending in :TAG applies only to the runner that passes that
# tag. A line without a seed and a reason fails the load, because it would match nothing.
load_known_failures() {
  local file=$1 tag=${2:-} name seed reason number=0 bad=0
  declare -gA known_reason=()
  [[ -f "$file" ]] || return 0
  while read -r name seed reason; do
    number=$((number + 1))
    [[ -z "$name" || "$name" == \#* ]] && continue
    if [[ ! "$seed" =~ ^([0-9]+|\*)$ || -z "$reason" ]]; then
      echo "${file#"$root"/}:$number: expected a test name, a seed or *, and a reason"
      bad=1
      continue
    fi
    if [[ "$name" == *:* ]]; then
      [[ -n "$tag" && "${name##*:}" == "$tag" ]] || continue
      name=${name%:*}
    fi
    known_reason["$name $seed"]="$reason"
  done <"$file"
  return $bad
}

# Print the reason a run is listed as a known failure, by its seed or by *, or fail
known_failure() {
  local name=$1 seed=$2
  if [[ -n "${known_reason["$name $seed"]+x}" ]]; then
    echo "${known_reason["$name $seed"]}"
  elif [[ -n "${known_reason["$name *"]+x}" ]]; then
    echo "${known_reason["$name *"]}"
  else
    return 1
  fi
}

# Count the runs whose name matches the filter
count_selected() {
  local list=$1 filter=$2
  grep -v '^#' "$list" | awk 'NF' | awk '{print $1}' | grep -cE "$filter"
}

# Start run_one NAME SEED ARGS... for every selected run, jobs at a time, each in a job slot,
# and wait for all
run_selected() {
  local list=$1 filter=$2 jobs=$3 name seed args
  while read -r name seed args; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    [[ "$name" =~ $filter ]] || continue
    while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
    # shellcheck disable=SC2086
    hold_slot run_one "$name" "$seed" $args &
  done <"$list"
  wait
}

# Run a command in a job slot. Runners started side by side share the slots of JOB_SLOTS, a
# folder of lock files, one for each command that may run at a time, so that together they
# keep every core busy without running more than a core's share each. The command waits for a
# free slot. Without JOB_SLOTS it runs at once. A command that holds a slot must not wait for
# another one, or the slots can all be held by waiting commands.
hold_slot() {
  local slot fd status
  if [[ -z "${JOB_SLOTS:-}" ]]; then
    "$@"
    return
  fi
  while true; do
    for slot in "$JOB_SLOTS"/slot.*; do
      [[ -f "$slot" ]] || continue
      exec {fd}>>"$slot"
      if flock -n "$fd"; then
        "$@"
        status=$?
        flock -u "$fd"
        exec {fd}>&-
        return $status
      fi
      exec {fd}>&-
    done
    sleep 1
  done
}

# Make the slots of JOB_SLOTS, one for each of COUNT commands
make_slots() {
  local count=$1 index
  [[ -n "${JOB_SLOTS:-}" ]] || return 0
  mkdir -p "$JOB_SLOTS"
  for ((index = 1; index <= count; index++)); do
    touch "$JOB_SLOTS/slot.$index"
  done
}

# Print the runs of a test list that the CI tier names (test name and seed, a line each), in the
# tier's order, with their arguments from the list. Fails on a tier run that the list lacks.
tier_runs() {
  local list=$1 tier=$2
  if [[ ! -f "$tier" ]]; then
    echo "no CI tier at $tier" >&2
    return 1
  fi
  awk -v tier_file="$tier" '
    NF == 0 || $1 ~ /^#/ { next }
    FILENAME == tier_file { order[++count] = $1 " " $2; next }
    !(($1 " " $2) in line) { line[$1 " " $2] = $0 }
    END {
      for (index_ = 1; index_ <= count; index_++) {
        if (order[index_] in line) {
          print line[order[index_]]
        } else {
          print "dv/tests/tier: no run " order[index_] " in the test lists" >"/dev/stderr"
          missing = 1
        }
      }
      exit missing
    }' "$tier" "$list"
}

# Print each failure and the closing count from the verdict files that run_one left in the
# results folder; fail on a failure not listed as known
summarize_results() {
  local list=$1 filter=$2 results=$3 logs=$4
  local name seed args result reason passed=0 failed=0 unexpected=0
  while read -r name seed args; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    [[ "$name" =~ $filter ]] || continue
    result=$(cat "$results/${name}_${seed}" 2>/dev/null || echo FAIL)
    if [[ "$result" == PASS ]]; then
      passed=$((passed + 1))
      known_failure "$name" "$seed" >/dev/null &&
        echo "note: $name seed $seed passes but is listed as a known failure"
    else
      failed=$((failed + 1))
      if reason=$(known_failure "$name" "$seed"); then
        echo "known failure: $name seed $seed: $reason"
      else
        unexpected=$((unexpected + 1))
        echo "failure: $name seed $seed (log $logs/${name}_${seed}.log)"
      fi
    fi
  done <"$list"
  echo "$passed passed, $failed failed"
  ((unexpected == 0))
}

# Print a digest of the design, testbench and bound checker sources under a folder
source_digest() {
  (cd "$1" && find rtl dv/tb dv/formal/credit_props.sv dv/formal/credit_bind.sv -type f -print0 |
    sort -z | xargs -0 sha256sum) | sha256sum | cut -d ' ' -f 1
}

# Write the verdict of every selected run (PASS or FAIL, name, seed) after a line that gives
# the digest of the sources they ran on
write_verdicts() {
  local list=$1 filter=$2 results=$3 digest=$4 file=$5 name seed args
  {
    echo "sources $digest"
    while read -r name seed args; do
      [[ -z "$name" || "$name" == \#* ]] && continue
      [[ "$name" =~ $filter ]] || continue
      echo "$(cat "$results/${name}_${seed}" 2>/dev/null || echo FAIL) $name $seed"
    done <"$list"
  } >"$file"
}
