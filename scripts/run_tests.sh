#!/usr/bin/env bash
# Run the unit tests, the model self-tests and the top-level tests;
# suite names as arguments (unit_regs, model, top) run only those
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

build="${BUILD:-build}/test"
known_list=dv/known_failures.txt
suite_timeout=${SUITE_TIMEOUT:-1800}
mkdir -p "$build"
verdicts="$build/verdicts.txt"
selected=${*:+ $* }
: >"$verdicts"

# A suite prints PASS/FAIL lines. A suite that exits non-zero without a FAIL
# line of its own counts as one failure under its own name.
run_suite() {
  local suite=$1
  shift
  if [[ -n "$selected" && "$selected" != *" $suite "* ]]; then
    return 0
  fi
  local log="$build/$suite.log"
  echo "== $suite"
  timeout "$suite_timeout" "$@" >"$log" 2>&1
  local status=$?
  grep -E '^(PASS|FAIL): ' "$log" | tee -a "$verdicts"
  if [[ $status -ne 0 ]] && ! grep -q -E '^FAIL: ' "$log"; then
    tail -n 20 "$log"
    echo "FAIL: $suite exit status $status" | tee -a "$verdicts"
  fi
  if [[ $status -eq 0 ]] && ! grep -q -E '^(PASS|FAIL): ' "$log"; then
    echo "FAIL: $suite printed no verdict" | tee -a "$verdicts"
  fi
}

for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  run_suite "unit_$unit" bash "$script"
done

if [[ -d dv/model/tests ]]; then
  model_selftest() {
    if python3 -m pytest -q dv/model/tests; then
      echo "PASS: model_selftest"
    else
      echo "FAIL: model_selftest pytest"
      return 1
    fi
  }
  export -f model_selftest
  run_suite model bash -c model_selftest
fi

if [[ -x dv/tb/run.sh ]]; then
  run_suite top dv/tb/run.sh
elif [[ -f dv/tb/Makefile ]]; then
  run_suite top make --no-print-directory -C dv/tb test
fi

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
