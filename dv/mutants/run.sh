#!/usr/bin/env bash
# Mutant runner
# Usage: dv/mutants/run.sh [ID ...]   (no ID runs every row of dv/mutants/mutants.tsv)
# A row's test is a top-level test and seed ("rand_s4 1"), a unit testbench and seed
# ("dv/sc 9") or an equivalence proof ("prove sby", see prove.sh).
# Settings: MUTANT_JOBS mutants at a time (the cores), MUTANT_BUILD_JOBS compile jobs each (1),
# MUTANT_VFLAGS extra Verilator options of the top-level model (-fno-dfg -fno-table),
# MUTANT_TIMEOUT seconds per test run (1200), MUTANT_OPT the compiler's optimization of every
# model's fast code (-Og), MUTANT_BASELINE=0 skips the unmutated run,
# MUTANT_PASSED names the verdicts of a top-level run (dv/run_tests.sh writes them in its work
# folder), whose passes on the same sources stand for the unmutated run of the CI tier's tests,
# MUTANT_PASSED_AFTER names a file that appears once that run has ended (wait for it),
# MUTANT_KEEP=1 keeps each copy's compiled model, MUTANT_SEARCH=1 runs every test of
# MUTANT_TESTLIST (dv/tests/testlist, or a unit testbench such as dv/mshr) against each
# mutant and names the tests that kill it.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
# shellcheck source=dv/lib.sh
source "$root/dv/lib.sh"
table="$root/dv/mutants/mutants.tsv"
waivers="$root/dv/mutants/waivers.tsv"
testlist="$root/dv/tests/testlist"
search_list=${MUTANT_TESTLIST:-$testlist}
search_list=${search_list%/}
search_unit=""
[[ $search_list == dv/* && -x "$root/$search_list/run.sh" ]] && search_unit=$search_list
runner="$root/dv/run_tests.sh"
out=${MUTANT_OUT:-"$root/build/mutants"}
cores=$(nproc)
mutant_jobs=${MUTANT_JOBS:-$cores}
build_jobs=${MUTANT_BUILD_JOBS:-1}
# Allow a test twice its time at -O1, because the models are compiled for a short build
limit=${MUTANT_TIMEOUT:-1200}
# Build without Verilator's data-flow graph and table optimizations. They rename and reorder
# the model's variables after most one-line faults (the data-flow graph its signals, the tables
# their index variables, which are numbered across the model), which changes the model's header
# and so recompiles every object. Without them a fault changes one or two files and the rest come
# from the cache.
vflags=${MUTANT_VFLAGS--fno-dfg -fno-table}
# Compile the models' fast code at -Og and their slow code at -O0 (the runners' setting). A test
# runs about 2.5 times as fast as at -O0, a cold build takes about a quarter more CPU, and a copy
# compiles only the few files that its fault changed. The two levels also keep the fast and slow
# precompiled headers apart in the cache: with the same options they share one entry, and every
# object built against the other header misses the cache in the copies that build next.
opt=${MUTANT_OPT:--Og}
baseline=${MUTANT_BASELINE:-1}
keep=${MUTANT_KEEP:-0}
search=${MUTANT_SEARCH:-0}
passed_before=${MUTANT_PASSED:-}
passed_after=${MUTANT_PASSED_AFTER:-}
[[ $search == 1 ]] && out="$out/search"
# Allow a whole run (build and test) this long before it counts as a time-out
run_limit=$((limit + 3600))

cd "$root" || exit 2

# Check that the runner takes a test list, a work folder and a time limit
for setting in DV_TESTLIST DV_WORK DV_TIMEOUT DV_FILELIST DV_JOBS; do
  if ! grep -q "$setting" "$runner"; then
    echo "error: dv/run_tests.sh does not read $setting"
    exit 2
  fi
done

# Reuse compiled objects between copies where a compiler cache is installed. Each copy builds
# from its own folder with relative source paths, so the generated code of an unchanged
# module is the same in every copy and hits the cache.
if [[ -z "${OBJCACHE:-}" ]] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${MUTANT_CCACHE_DIR:-"$out/ccache"}
  export CCACHE_BASEDIR="$out"
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}
  mkdir -p "$CCACHE_DIR"
  ccache --zero-stats >/dev/null 2>&1
  echo "compiler cache: ccache in ${CCACHE_DIR#"$root"/}"
elif [[ -n "${OBJCACHE:-}" ]]; then
  echo "compiler cache: $OBJCACHE, as set by the caller"
else
  echo "compiler cache: none (install ccache to cut each copy's build to its changed files)"
fi

# Read the table and the waivers
declare -A row_file=() row_line=() row_old=() row_new=() row_test=() row_seed=() waived=()
ids=()
while IFS=$'\t' read -r id unit class file line old new test; do
  [[ -z "$id" || $id == \#* ]] && continue
  row_file[$id]=$file
  row_line[$id]=$line
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=${test% *}
  row_seed[$id]=${test##* }
  ids+=("$id")
done <"$table"
if [[ -f "$waivers" ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z "$id" || $id == \#* ]] && continue
    waived[$id]=$reason
  done <"$waivers"
fi
if ((${#waived[@]} > 2)); then
  echo "error: ${#waived[@]} waivers in dv/mutants/waivers.tsv, at most 2 are allowed"
  exit 2
fi

# Select rows
if (($# > 0)); then
  for id in "$@"; do
    if [[ -z "${row_file[$id]+x}" ]]; then
      echo "error: no mutant $id in dv/mutants/mutants.tsv"
      exit 2
    fi
  done
  selected=("$@")
else
  selected=("${ids[@]}")
fi

# Find the test's line in the test list (name, seed and extra arguments)
test_entry() {
  cat "$root"/dv/tests/testlist* |
    awk -v name="$1" -v seed="$2" '$1 == name && $2 == seed { print; exit }'
}

# Copy the RTL snapshot
make_copy() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/snapshot/rtl" "$out/snapshot/dv" "$dir"
}

# Replace that line with the new text, keeping its indent
apply() {
  local file=$1 line=$2
  NEW=$3 awk -v at="$line" '
    NR == at {
      indent = $0
      sub(/[^ \t].*$/, "", indent)
      $0 = indent ENVIRON["NEW"]
    }
    { print }
  ' "$file" >"$file.new" && mv "$file.new" "$file"
}

# Build and run one test list (testlist) through the copy's own runner, into run.log, and
# remove the model unless it is kept
run_tests() {
  local dir=$1 list=${2:-$1/testlist} log=${3:-$1/run.log} keep_model=${4:-$keep}
  env DV_JOBS="$build_jobs" DV_FILELIST=rtl/pt_llc.f DV_TESTLIST="$list" DV_VFLAGS="$vflags" \
    DV_WORK="$dir/work" DV_TIMEOUT="$limit" DV_FILTER=. DV_COVERAGE=0 DV_SEEDS=all DV_OPT="$opt" \
    timeout "$run_limit" "$dir/dv/run_tests.sh" >"$log" 2>&1
  local status=$?
  # Note when the model was built, to split build and test time
  stat -c %Y "$dir/work/obj/pt_llc_tb" >"$dir/built_at" 2>/dev/null || date +%s >"$dir/built_at"
  [[ $keep_model == 1 ]] || rm -rf "$dir/work/obj"
  return $status
}

# Read the verdicts of a run: write the failing tests to killers and print the outcome
# and the test seconds
judge() {
  local dir=$1
  local name seed _ verdict time seconds=0 failed=0 timed_out=0 missing=0
  : >"$dir/killers"
  if grep -q '^build failed' "$dir/run.log"; then
    echo "no build 0"
    return
  fi
  while read -r name seed _; do
    verdict=$(grep -E "^(PASS|FAIL) $name seed $seed " "$dir/run.log" | tail -n 1)
    if [[ -z $verdict ]]; then
      missing=1
      continue
    fi
    time=$(sed -nE 's/.* in ([0-9]+) s.*/\1/p' <<<"$verdict")
    seconds=$((seconds + ${time:-0}))
    if [[ $verdict == *"(timed out)"* ]]; then
      timed_out=1
    elif [[ $verdict == FAIL* ]]; then
      failed=1
      echo "$name $seed" >>"$dir/killers"
    fi
  done <"$dir/testlist"
  if ((failed)); then
    echo "killed $seconds"
  elif ((timed_out)); then
    echo "time-out $seconds"
  elif ((missing)); then
    echo "error $seconds"
  else
    echo "survived $seconds"
  fi
}

# List the tests to run: the row's own test, or every test of the list
write_testlist() {
  local dir=$1 name=$2 seed=$3
  if [[ $search == 1 ]]; then
    awk 'NF && $1 !~ /^#/' "$search_list" >"$dir/testlist"
  else
    test_entry "$name" "$seed" >"$dir/testlist"
  fi
  [[ -s "$dir/testlist" ]]
}

# Run a unit testbench with some of its seeds, in a copy, and note when it was built. Its
# generated files are compiled one by one, not joined into one file for each compile job, so
# that a copy recompiles only the files that its fault changed.
run_unit() {
  local dir=$1 unit=$2 seeds=$3 log=$4
  local name=${unit#dv/}
  local status
  env "${name^^}_SEEDS=$seeds" "${name^^}_JOBS=$build_jobs" UNIT_COVERAGE=0 UNIT_OPT="$opt" \
    UNIT_VFLAGS="--output-groups 0" timeout "$run_limit" "$dir/$unit/run.sh" >"$log" 2>&1
  status=$?
  stat -c %Y "$dir/build/dv_$name/obj/pt_${name}_tb" >"$dir/built_at" 2>/dev/null ||
    date +%s >"$dir/built_at"
  [[ $keep == 1 ]] || rm -rf "$dir/build/dv_$name/obj"
  return $status
}

# Read the verdict of one unit testbench seed. A failed seed is a kill only when its log
# holds a failed check; without one it stopped on a time-out or a crash.
judge_unit() {
  local dir=$1 unit=$2 seed=$3 log=$4 status=$5
  local name=${unit#dv/}
  local seed_log="$dir/build/dv_$name/logs/seed$seed.log"
  local seed_status
  seed_status=$(cat "$dir/build/dv_$name/logs/seed$seed.status" 2>/dev/null || echo "")
  if grep -q "^$name: build failed" "$log"; then
    echo "no build"
  elif ((status == 124)) || [[ $seed_status == 124 ]]; then
    echo time-out
  elif [[ ! -f "$seed_log" ]]; then
    echo error
  elif grep -qE "ERROR|FAIL|%Error|Assertion" "$seed_log"; then
    echo killed
  elif grep -qE "^$name: seed $seed (FAILED|stopped)" "$log" ||
    [[ -n $seed_status && $seed_status != 0 ]]; then
    echo error
  else
    echo survived
  fi
}

# Read the verdict of every seed that a unit testbench ran: seed and outcome, a line each
judge_unit_seeds() {
  local dir=$1 unit=$2 log=$3 status=$4
  local seed
  for seed in $(sed -nE "s/^${unit#dv/}: seed ([0-9]+) .*/\1/p" "$log" | sort -nu); do
    echo "$seed $(judge_unit "$dir" "$unit" "$seed" "$log" "$status")"
  done
  grep -q "^${unit#dv/}: build failed" "$log" && echo "- no build"
}

# Wait until the unmodified copy has built the model, so that a copy's build finds every
# unchanged object in the compiler cache instead of compiling it again alongside the others.
# The runners print their first test or seed line once the model is built.
wait_for_baseline() {
  local model=$1 log started
  [[ $baseline == 1 ]] || return 0
  if [[ $model == top ]]; then
    log="$out/baseline/run.log"
    started="^running [0-9]+ tests"
  else
    log="$out/baseline/$model.log"
    started="^$model: seed "
  fi
  until grep -qE "$started" "$log" 2>/dev/null || [[ -e "$out/baseline/$model.done" ]] ||
    [[ -e "$out/baseline/result" ]]; do
    sleep 5
  done
}

# Run one mutant and write its result line: id, outcome, line used, build and test seconds
run_mutant() {
  local id=$1
  local dir="$out/$id"
  local file=${row_file[$id]} name=${row_test[$id]} seed=${row_seed[$id]}
  local start found outcome built_at status
  start=$(date +%s)
  make_copy "$dir"

  # Find the line
  found=$("$root/dv/mutants/locate.sh" "$dir/$file" "${row_line[$id]}" "${row_old[$id]}" \
    2>"$dir/located")
  status=$?
  [[ -s "$dir/located" ]] && echo "$id: $(cat "$dir/located")"
  if ((status != 0)); then
    outcome="line gone"
    ((status == 3)) && outcome="ambiguous"
    printf '%s\t%s\t-\t0\t0\n' "$id" "$outcome" >"$dir/result"
    return
  fi

  # Prove a row marked as proved, on the unmodified copy
  if [[ $search == 0 && $name == prove ]]; then
    outcome="not proved"
    hold_slot "$dir/dv/mutants/prove.sh" "$id" >"$dir/run.log" 2>&1 && outcome=proved
    printf '%s\t%s\t%s\t0\t%s\n' "$id" "$outcome" "$found" "$(($(date +%s) - start))" \
      >"$dir/result"
    return
  fi

  # Apply the fault
  apply "$dir/$file" "$found" "${row_new[$id]}"
  diff "$out/snapshot/$file" "$dir/$file" >"$dir/mutant.diff"
  if [[ $(grep -c '^[<>]' "$dir/mutant.diff") -ne 2 ]]; then
    printf '%s\terror\t%s\t0\t0\n' "$id" "$found" >"$dir/result"
    return
  fi

  # Run the row's test
  if [[ $search == 1 && -n $search_unit ]]; then
    wait_for_baseline "${search_unit#dv/}"
    start=$(date +%s)
    run_unit "$dir" "$search_unit" "" "$dir/run.log"
    judge_unit_seeds "$dir" "$search_unit" "$dir/run.log" $? >"$dir/outcomes"
    : >"$dir/killers"
    awk '$2 == "killed" { print unit, $1 }' unit="$search_unit" "$dir/outcomes" >"$dir/killers"
    if grep -q "no build" "$dir/outcomes"; then
      outcome="no build"
    elif [[ -s "$dir/killers" ]]; then
      outcome=killed
    elif grep -qvE "survived$" "$dir/outcomes"; then
      outcome=error
    else
      outcome=survived
    fi
  elif [[ $search == 0 && $name == dv/* ]]; then
    if [[ ! -x "$dir/$name/run.sh" ]]; then
      printf '%s\tno such test\t%s\t0\t0\n' "$id" "$found" >"$dir/result"
      return
    fi
    wait_for_baseline "${name#dv/}"
    start=$(date +%s)
    run_unit "$dir" "$name" "$seed" "$dir/run.log"
    outcome=$(judge_unit "$dir" "$name" "$seed" "$dir/run.log" $?)
  else
    if ! write_testlist "$dir" "$name" "$seed"; then
      printf '%s\tno such test\t%s\t0\t0\n' "$id" "$found" >"$dir/result"
      return
    fi
    wait_for_baseline top
    start=$(date +%s)
    run_tests "$dir"
    status=$?
    read -r outcome _ < <(judge "$dir")
    [[ $outcome == no ]] && outcome="no build"
    [[ $status -eq 124 ]] && outcome=time-out
  fi
  built_at=$(cat "$dir/built_at")
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$outcome" "$found" \
    "$((built_at - start))" "$(($(date +%s) - built_at))" >"$dir/result"
}

# Take the tests of the CI tier out of the unmutated copy's test list into its deferred list,
# when the passes of a top-level run on the same sources are to stand for them. That run may
# still be going, so its verdicts are read at the end (reuse_passes).
defer_tier_tests() {
  local dir=$1 name seed args
  : >"$dir/deferred"
  [[ -n $passed_before ]] || return 0
  cat "$root"/dv/tests/testlist* >"$dir/all_runs"
  if ! tier_runs "$dir/all_runs" "$root/dv/tests/tier" >"$dir/tier" 2>"$dir/tier.log"; then
    cat "$dir/tier.log"
    return 0
  fi
  while read -r name seed args; do
    if awk -v name="$name" -v seed="$seed" '$1 == name && $2 == seed { found = 1 } END { exit !found }' \
        "$dir/tier"; then
      echo "$name $seed $args" >>"$dir/deferred"
    else
      echo "$name $seed $args"
    fi
  done <"$dir/testlist" >"$dir/testlist.run"
  mv "$dir/testlist.run" "$dir/testlist"
  echo "baseline: $(wc -l <"$dir/deferred") tests of the CI tier wait for the verdicts of $passed_before, $(wc -l <"$dir/testlist") run here"
}

# Take the deferred tests that passed in the top-level run on the same sources into the list of
# reused passes, and run the others on the unmutated copy's kept model
reuse_passes() {
  local dir="$out/baseline" digest name seed args
  : >"$dir/reused"
  : >"$dir/late"
  [[ -s "$dir/deferred" ]] || return 0
  if [[ -n $passed_after && ! -e $passed_after ]]; then
    echo "baseline: waiting for $passed_after before reading $passed_before"
    until [[ -e $passed_after ]]; do sleep 10; done
  fi
  digest=$(source_digest "$out/snapshot")
  if [[ ! -f $passed_before ]]; then
    echo "baseline: no verdicts at $passed_before, the tier's tests run unmutated"
    cp "$dir/deferred" "$dir/late"
  elif [[ $(head -n 1 "$passed_before") != "sources $digest" ]]; then
    echo "baseline: the verdicts of $passed_before are of other sources, the tier's tests run unmutated"
    cp "$dir/deferred" "$dir/late"
  else
    while read -r name seed args; do
      if grep -qx "PASS $name $seed" "$passed_before"; then
        echo "$name $seed $args" >>"$dir/reused"
      else
        echo "$name $seed $args" >>"$dir/late"
      fi
    done <"$dir/deferred"
    echo "baseline: $(wc -l <"$dir/reused") tests passed unmutated in $passed_before"
  fi
  if [[ -s "$dir/late" ]]; then
    echo "baseline: running $(wc -l <"$dir/late") tests unmutated"
    run_tests "$dir" "$dir/late" "$dir/late.log" 0
  fi
  rm -rf "$dir/work/obj"
}

# Run the rows' tests on an unmodified copy, so that a kill means the fault. The top-level
# model is built once for every distinct test, and each unit testbench once with the seeds of
# all its rows. Every seed's outcome must be survived.
run_baseline() {
  local dir="$out/baseline"
  local start id unit seed
  local -A unit_seeds=()
  start=$(date +%s)
  # Build with every job slot, because the other mutants wait for this build
  build_jobs=$mutant_jobs
  make_copy "$dir"
  if [[ $search == 1 && -n $search_unit ]]; then
    run_unit "$dir" "$search_unit" "" "$dir/${search_unit#dv/}.log"
    judge_unit_seeds "$dir" "$search_unit" "$dir/${search_unit#dv/}.log" $? |
      while read -r seed outcome; do
        echo "$outcome" >"$dir/${search_unit#dv/}_$seed.outcome"
      done
    touch "$dir/${search_unit#dv/}.done"
  elif [[ $search == 1 ]]; then
    write_testlist "$dir" - -
  else
    for id in "${selected[@]}"; do
      [[ ${row_test[$id]} == dv/* || ${row_test[$id]} == prove ]] && continue
      test_entry "${row_test[$id]}" "${row_seed[$id]}"
    done | sort -u >"$dir/testlist"
    defer_tier_tests "$dir"
    for id in "${selected[@]}"; do
      [[ ${row_test[$id]} == dv/* ]] || continue
      unit_seeds[${row_test[$id]}]+="${row_seed[$id]} "
    done
  fi
  # Build the top-level model and each unit testbench side by side, and keep the top-level
  # model for the deferred tests
  (
    if [[ -s "$dir/testlist" ]]; then
      run_tests "$dir" "$dir/testlist" "$dir/run.log" 1
    elif [[ -s "$dir/deferred" ]]; then
      DV_BUILD_ONLY=1 run_tests "$dir" "$dir/testlist" "$dir/run.log" 1
    fi
    touch "$dir/top.done"
  ) &
  for unit in "${!unit_seeds[@]}"; do
    (
      run_unit "$dir" "$unit" "${unit_seeds[$unit]}" "$dir/${unit#dv/}.log"
      status=$?
      for seed in ${unit_seeds[$unit]}; do
        judge_unit "$dir" "$unit" "$seed" "$dir/${unit#dv/}.log" "$status" \
          >"$dir/${unit#dv/}_$seed.outcome"
      done
      touch "$dir/${unit#dv/}.done"
    ) &
  done
  wait
  echo "$(($(date +%s) - start))" >"$dir/result"
}

# Report one finished job
report() {
  local id=$1 outcome line build_time test_time
  if [[ $id == baseline ]]; then
    echo "baseline: $(cat "$out"/baseline/run.log "$out"/baseline/*.outcome 2>/dev/null |
      grep -cE '^(PASS |survived)') passed, $(cat "$out"/baseline/run.log \
      "$out"/baseline/*.outcome 2>/dev/null | grep -cE '^(FAIL |killed|error|time-out|no build)')" \
      "failed in $(cat "$out/baseline/result") s"
    return
  fi
  IFS=$'\t' read -r _ outcome line build_time test_time <"$out/$id/result"
  printf '%-4s %-10s %s:%s  %s %s  build %s s, test %s s\n' "$id" "$outcome" \
    "${row_file[$id]}" "$line" "${row_test[$id]}" "${row_seed[$id]}" "$build_time" "$test_time"
  if [[ $search == 1 && -s "$out/$id/killers" ]]; then
    echo "     killed by: $(tr '\n' ',' <"$out/$id/killers" | sed 's/,$//; s/,/, /g')"
  fi
}

# Take one snapshot of the RTL and testbenches, so that every copy starts from the same design
mkdir -p "$out/snapshot"
rm -rf "$out/snapshot"/*
cp -r rtl dv "$out/snapshot"
overall_start=$(date +%s)
queue=()
[[ $baseline == 1 ]] && queue+=(baseline)
# Start the proofs first, because they need no model and take longest
for id in "${selected[@]}"; do
  [[ $search == 0 && ${row_test[$id]} == prove ]] && queue+=("$id")
done
for id in "${selected[@]}"; do
  [[ $search == 0 && ${row_test[$id]} == prove ]] || queue+=("$id")
done
echo "running ${#selected[@]} mutants, $mutant_jobs at a time with $build_jobs compile jobs each"

# Run the jobs with limited parallelism and report each as it ends
declare -A job_of=()
reap() {
  local pid
  wait -n
  for pid in "${!job_of[@]}"; do
    if ! kill -0 "$pid" 2>/dev/null; then
      report "${job_of[$pid]}"
      unset "job_of[$pid]"
    fi
  done
}
for id in "${queue[@]}"; do
  while ((${#job_of[@]} >= mutant_jobs)); do
    reap
  done
  echo "$id: started"
  if [[ $id == baseline ]]; then
    run_baseline &
  else
    run_mutant "$id" &
  fi
  job_of[$!]=$id
done
while ((${#job_of[@]} > 0)); do
  reap
done
total=$(($(date +%s) - overall_start))

# Check the baseline: a test that fails without a fault proves nothing. The deferred tests of
# the tier passed in the top-level run or run now.
declare -A base_fail=()
if [[ $baseline == 1 ]]; then
  reuse_passes
  while read -r verdict name _ seed _; do
    [[ $verdict == PASS ]] || base_fail["$name $seed"]=1
  done < <(cat "$out/baseline/run.log" "$out/baseline/late.log" 2>/dev/null | grep -E '^(PASS|FAIL) ')
  # Read both logs with grep itself: late.log is missing when no test ran late, and cat's
  # failure would fail the pipe and mark every test as failed
  while read -r name seed _; do
    if ! grep -qsE "^PASS $name seed $seed " "$out/baseline/run.log" "$out/baseline/late.log"; then
      base_fail["$name $seed"]=1
    fi
  done < <(cat "$out/baseline/testlist" "$out/baseline/late" 2>/dev/null)
  if [[ $search == 1 && -n $search_unit ]]; then
    for file in "$out/baseline/${search_unit#dv/}"_*.outcome; do
      seed=${file##*_}
      seed=${seed%.outcome}
      [[ $(cat "$file") == survived ]] || base_fail["$search_unit $seed"]=1
    done
  fi
  for id in "${selected[@]}"; do
    [[ $search == 0 && ${row_test[$id]} == dv/* ]] || continue
    if [[ $(cat "$out/baseline/${row_test[$id]#dv/}_${row_seed[$id]}.outcome" 2>/dev/null) != survived ]]; then
      base_fail["${row_test[$id]} ${row_seed[$id]}"]=1
    fi
  done
fi

# Summarize
declare -A count=()
failures=()
printf '%-4s %-10s %-8s %-18s %8s %8s\n' id outcome line test build_s test_s >"$out/summary.txt"
for id in "${selected[@]}"; do
  IFS=$'\t' read -r _ outcome line build_time test_time <"$out/$id/result"
  test="${row_test[$id]} ${row_seed[$id]}"
  [[ $search == 1 ]] && test=all
  if [[ $search == 1 && $outcome == killed ]]; then
    outcome=survived
    while read -r name seed; do
      [[ -n "${base_fail[$name $seed]+x}" ]] || outcome=killed
    done <"$out/$id/killers"
  elif [[ $search == 0 && -n "${base_fail[$test]+x}" ]]; then
    outcome=invalid
  elif [[ $outcome == survived && -n "${waived[$id]+x}" ]]; then
    outcome=waived
  fi
  count[$outcome]=$((${count[$outcome]:-0} + 1))
  printf '%-4s %-10s %-8s %-18s %8s %8s\n' "$id" "$outcome" "$line" "$test" \
    "$build_time" "$test_time" >>"$out/summary.txt"
  case $outcome in
    killed | waived | proved) ;;
    survived) failures+=("$id survived: needs a new test or an equivalence proof") ;;
    time-out) failures+=("$id timed out") ;;
    "no build" | "line gone") failures+=("$id $outcome: remove the row from the table") ;;
    invalid) failures+=("$id: its test $test fails without the fault") ;;
    ambiguous) failures+=("$id: the old text is on several lines but not on the row's line") ;;
    "not proved") failures+=("$id not proved equivalent (log build/mutants/$id/run.log)") ;;
    *) failures+=("$id: $outcome") ;;
  esac
done
cat "$out/summary.txt"
for failure in "${failures[@]}"; do
  echo "failure: $failure"
done
summary=""
for outcome in killed proved survived waived "not proved" time-out "no build" "line gone" \
  ambiguous invalid error "no such test"; do
  [[ -n "${count[$outcome]:-}" ]] && summary+="${count[$outcome]} $outcome, "
done
if [[ "${OBJCACHE:-}" == ccache ]]; then
  echo "compiler cache: $(ccache --print-stats 2>/dev/null |
    awk -F'\t' '$1 ~ /^(direct_cache_hit|preprocessed_cache_hit)$/ { hit += $2 }
      $1 == "cache_miss" { miss = $2 } END { printf "%d hits, %d misses", hit, miss }')"
fi
echo "mutants: ${#selected[@]} run in $total s: ${summary%, }"
echo "mutants: $((${count[killed]:-0} + ${count[proved]:-0} + ${count[waived]:-0})) passed, ${#failures[@]} failed"
((${#failures[@]} == 0))
