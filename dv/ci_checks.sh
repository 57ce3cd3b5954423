#!/usr/bin/env bash
# Lint, structural check and tests of both builds, with one closing tally.
# Every check counts: a check that cannot run is a failure.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p build
passed=0
failed=0

check() {
  local name=$1
  shift
  local log=build/ci_$name.log
  if "$@" >"$log" 2>&1; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log $log)"
    tail -n 20 "$log"
  fi
}

for build in full min; do
  check "lint_$build" make lint BUILD=$build
  check "elab_$build" make elab BUILD=$build
  make test BUILD=$build >"build/ci_test_$build.log" 2>&1
  grep -E '^(FAILED|known issue):' "build/ci_test_$build.log"
  tally=$(grep -E '^test: [0-9]+ passed, [0-9]+ failed' "build/ci_test_$build.log" | tail -n 1)
  if [ -z "$tally" ]; then
    failed=$((failed + 1))
    echo "FAIL test_$build: the test runner gave no tally"
    tail -n 20 "build/ci_test_$build.log"
    continue
  fi
  echo "$build $tally"
  test_passed=$(sed -E 's/^test: ([0-9]+) passed.*/\1/' <<<"$tally")
  test_failed=$(sed -E 's/^test: [0-9]+ passed, ([0-9]+) failed.*/\1/' <<<"$tally")
  passed=$((passed + test_passed))
  failed=$((failed + test_failed))
  if [ "$test_passed" -eq 0 ]; then
    failed=$((failed + 1))
    echo "FAIL test_$build: no test passed"
  fi
done

# Planted faults of the units whose own tests pass
if dv/mutants/run.sh >build/ci_mutants.log 2>&1; then
  status=pass
else
  status=fail
fi
tally=$(grep -E '^mutants: [0-9]+ passed, [0-9]+ failed' build/ci_mutants.log | tail -n 1)
if [ -z "$tally" ]; then
  failed=$((failed + 1))
  echo "FAIL mutants: the run gave no tally"
  tail -n 20 build/ci_mutants.log
else
  echo "$tally"
  grep -vE '^(PASS|killed)' build/ci_mutants.log | grep -E 'surviv|FAIL|no test|gone|build' | head -n 20
  mut_passed=$(sed -E 's/^mutants: ([0-9]+) passed.*/\1/' <<<"$tally")
  mut_failed=$(sed -E 's/^mutants: [0-9]+ passed, ([0-9]+) failed.*/\1/' <<<"$tally")
  passed=$((passed + mut_passed))
  failed=$((failed + mut_failed))
  if [ "$status" = fail ] && [ "$mut_failed" -eq 0 ]; then
    failed=$((failed + 1))
    echo "FAIL mutants: the run failed without a counted failure"
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
