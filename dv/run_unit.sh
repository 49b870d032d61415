# Unit testbench runner
# Sourced by dv/UNIT/run.sh after it sets:
#   unit      short name, used for the build folder and the log lines
#   top       top module of the testbench
#   sources   Verilator arguments that name the design and testbench files
#   runs      "SEED PLUSARGS..." lines
#   seeds     seeds to run (empty runs every line)
#   jobs      seeds run at a time, and compile jobs up to UNIT_BUILD_JOBS (2)
# and optionally:
#   vflags        extra Verilator options
#   random_state  1 starts every flop from a random value of the seed
#   limit         seconds allowed for one seed (600)
#   sim           a script that compiles and runs in one step (top, file list, testbench,
#                 plusargs), with sim_list and sim_tb its file list and testbench
#   check_seed    a function (seed, log, status) that prints the seed's result and sets
#                 seed_passed and seed_failed
# UNIT_COVERAGE=1 builds with line and user coverage and writes one file per seed, UNIT_OPT
# sets the compiler's optimization of the model (Verilator's own by default), and UNIT_VFLAGS
# adds Verilator options.
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
# shellcheck source=dv/lib.sh
source "$root/dv/lib.sh"
coverage=${UNIT_COVERAGE:-0}
build="$root/build/dv_$unit"
[[ $coverage == 1 ]] && build="${build}_cov"
verilator=${VERILATOR:-verilator}
limit=${limit:-600}
random_state=${random_state:-0}
sim=${sim:-}
[[ -v vflags ]] || vflags=()

# Keep the selected seeds
if [[ -n "$seeds" ]]; then
  selected=()
  for run in "${runs[@]}"; do
    for seed in $seeds; do
      [[ "${run%% *}" == "$seed" ]] && selected+=("$run")
    done
  done
  runs=("${selected[@]}")
fi

# Pass on exit status 0 with the PASS line and no error report
if ! declare -F check_seed >/dev/null; then
  check_seed() {
    local seed=$1 log=$2 status=$3
    seed_passed=0
    seed_failed=0
    if [[ $status -eq 0 ]] && grep -q "^PASS seed $seed\b" "$log" \
        && ! grep -qE "^ERROR|%Error" "$log"; then
      seed_passed=1
      echo "$unit: seed $seed passed"
    else
      seed_failed=1
      [[ $status -eq 124 ]] && echo "  timed out after $limit s"
      grep -m 12 -E "ERROR|FAIL|%Error|Assertion|no response" "$log" | sed 's/^/  /'
      echo "$unit: seed $seed FAILED (log ${log#"$root"/})"
    fi
  }
fi

mkdir -p "$build/logs"
cd "$root" || exit 2
cover_flags=()
if [[ $coverage == 1 ]]; then
  if [[ -n "$sim" ]]; then
    echo "$unit: coverage needs the Verilator build, not $sim"
    echo "0 passed, 1 failed"
    exit 1
  fi
  rm -rf "$build/coverage"
  mkdir -p "$build/coverage"
  cover_flags=(--coverage-line --coverage-user)
fi

# Build with Verilator, unless a one-step simulator script is given
if [[ -n "$sim" ]]; then
  echo "$unit: running in $sim"
  runner=("$sim" "$top" "$sim_list" "$sim_tb")
else
  echo "$unit: building the testbench"
  opt_flags=()
  [[ -n "${UNIT_OPT:-}" ]] && opt_flags=(-MAKEFLAGS "OPT_FAST=$UNIT_OPT OPT_SLOW=-O0 OPT_GLOBAL=$UNIT_OPT")
  # Compile on at most two jobs: one large file of the model takes most of the time, and the
  # builds that run side by side in CI would otherwise start more compilers than memory holds
  build_jobs=${UNIT_BUILD_JOBS:-2}
  ((build_jobs > jobs)) && build_jobs=$jobs
  if ! hold_slot "$verilator" --binary --timing --assert -j "$build_jobs" "${opt_flags[@]}" \
      -Wno-fatal -Wno-lint -Wno-style "${vflags[@]}" "${cover_flags[@]}" ${UNIT_VFLAGS:-} \
      --top-module "$top" --Mdir "$build/obj" -o "$top" \
      "${sources[@]}" >"$build/logs/build.log" 2>&1; then
    tail -n 40 "$build/logs/build.log"
    echo "$unit: build failed"
    echo "0 passed, ${#runs[@]} failed"
    exit 1
  fi
  runner=("$build/obj/$top")
fi

# Run one seed into its log and keep its exit status
run_seed() {
  local seed=$1
  shift
  local log="$build/logs/seed$seed.log"
  local extra=()
  if [[ $random_state == 1 && -z "$sim" ]]; then
    extra+=(+verilator+rand+reset+2 "+verilator+seed+$seed")
  fi
  [[ $coverage == 1 ]] && extra+=("+verilator+coverage+file+$build/coverage/seed$seed.dat")
  # Note the CPU time, because the wall time grows with the machine's load
  local TIMEFORMAT='%0U %0S'
  { time timeout "$limit" "${runner[@]}" "+seed=$seed" "$@" "${extra[@]}" >"$log" 2>&1; } \
    2>"$build/logs/seed$seed.cpu"
  echo $? >"$build/logs/seed$seed.status"
}

# Run the seeds, a few at a time
for run in "${runs[@]}"; do
  seed=${run%% *}
  args=${run#* }
  [[ "$args" == "$seed" ]] && args=""
  rm -f "$build/logs/seed$seed.status"
  echo "$unit: seed $seed $args"
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  # shellcheck disable=SC2086
  hold_slot run_seed "$seed" $args &
done
wait

# Report each seed in order
passed=0
failed=0
for run in "${runs[@]}"; do
  seed=${run%% *}
  log="$build/logs/seed$seed.log"
  status=$(cat "$build/logs/seed$seed.status" 2>/dev/null || echo 1)
  check_seed "$seed" "$log" "$status"
  echo "$unit: seed $seed used $(awk '{ print $1 + $2 }' "$build/logs/seed$seed.cpu" 2>/dev/null) s of CPU"
  passed=$((passed + seed_passed))
  failed=$((failed + seed_failed))
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
