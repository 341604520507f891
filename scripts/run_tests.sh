#!/usr/bin/env bash
# Run the unit tests, the model self-tests and the top-level tests side by
# side; suite names as arguments (unit_regs, model, top) run only those
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

build="${BUILD:-build}/test"
known_list=dv/known_failures.txt
suite_timeout=${SUITE_TIMEOUT:-1800}
jobs=${TEST_JOBS:-$(nproc)}
selected=${*:+ $* }
mkdir -p "$build"
verdicts="$build/verdicts.txt"
: >"$verdicts"

# Suites
suites=()
for script in dv/unit/*/run.sh; do
  suites+=("unit_$(basename "$(dirname "$script")")")
done
[[ -d dv/model/tests ]] && suites+=(model)
[[ -f dv/tb/Makefile || -x dv/tb/run.sh ]] && suites+=(top)
chosen=()
for suite in "${suites[@]}"; do
  [[ -z "$selected" || "$selected" == *" $suite "* ]] && chosen+=("$suite")
done

# The top-level suite takes the whole job count, because it runs longest.
# The unit suites build and run one test at a time each and take half as
# many slots beside it while they last.
top_jobs=$jobs
unit_jobs=$(((jobs + 1) / 2))
if [[ " ${chosen[*]} " != *" top "* ]]; then
  unit_jobs=$jobs
fi

suite_command() {
  case $1 in
    unit_*) echo bash "dv/unit/${1#unit_}/run.sh" ;;
    model) echo python3 -m pytest -q dv/model/tests ;;
    top)
      if [[ -x dv/tb/run.sh ]]; then
        echo dv/tb/run.sh
      else
        echo make --no-print-directory -C dv/tb test JOBS="$top_jobs"
      fi
      ;;
  esac
}

# One suite: its log, its exit status and how long it took
run_suite() {
  local suite=$1 start status
  start=$(date +%s)
  timeout "$suite_timeout" $(suite_command "$suite") >"$build/$suite.log" 2>&1
  status=$?
  echo "$status" >"$build/$suite.status"
  echo "done: $suite, exit status $status, $(($(date +%s) - start)) s"
}

for suite in "${chosen[@]}"; do
  rm -f "$build/$suite.status"
done

# The top-level suite is the longest, so it starts first
if [[ " ${chosen[*]} " == *" top "* ]]; then
  run_suite top &
fi
for suite in "${chosen[@]}"; do
  [[ $suite == top ]] || echo "$suite"
done | {
  export -f run_suite suite_command
  export build suite_timeout top_jobs
  xargs -r -P "$unit_jobs" -I{} bash -c 'run_suite {}'
}
wait

# A suite prints PASS/FAIL lines. A suite that exits non-zero without a FAIL
# line of its own counts as one failure under its own name, and so does one
# that printed no verdict at all.
for suite in "${chosen[@]}"; do
  log="$build/$suite.log"
  status=$(cat "$build/$suite.status" 2>/dev/null || echo missing)
  echo "== $suite"
  if [[ $suite == model ]]; then
    if [[ $status == 0 ]]; then
      echo "PASS: model_selftest" >>"$log"
    else
      echo "FAIL: model_selftest pytest" >>"$log"
    fi
  fi
  grep -E '^(PASS|FAIL): ' "$log" | tee -a "$verdicts"
  if [[ $status != 0 ]] && ! grep -q -E '^FAIL: ' "$log"; then
    tail -n 20 "$log"
    if [[ $status == 124 ]]; then
      echo "FAIL: $suite timeout after $suite_timeout s" | tee -a "$verdicts"
    else
      echo "FAIL: $suite exit status $status" | tee -a "$verdicts"
    fi
  fi
  if [[ $status == 0 ]] && ! grep -q -E '^(PASS|FAIL): ' "$log"; then
    echo "FAIL: $suite printed no verdict" | tee -a "$verdicts"
  fi
done

# Known failures are reported but do not fail the target
passed=$(grep -c '^PASS: ' "$verdicts")
failed=0
unexpected=0
while read -r _ name reason; do
  failed=$((failed + 1))
  known=$(awk -v test="$name" '$1 == test { $1 = ""; sub(/^ /, ""); print; exit }' \
    "$known_list" 2>/dev/null)
  if [[ -n "$known" ]]; then
    echo "known failure: $name ($known)"
  else
    echo "unexpected failure: $name $reason"
    unexpected=$((unexpected + 1))
  fi
done < <(grep '^FAIL: ' "$verdicts")

# Known failures are listed above and in the README, and only unexpected
# ones count as failed in the closing line
echo "$((failed - unexpected)) known failures listed in $known_list"
echo "$passed passed, $unexpected failed" | tee "$build/summary.txt"
[[ $unexpected -eq 0 ]]
