#!/usr/bin/env bash
# Run every test listed in dv/*/tests.list, in parallel, and tally them.
# A line of a list: NAME BUILDS TOP FILELIST SEED [+plusarg ...], where BUILDS
# is full, min or all.
# A test passes when the simulator exits 0 and its log ends with TEST PASSED.
# Tests named in dv/known_issues.list still run; their failures are shown but
# not counted as failures.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${TEST_OUT:-$root/build/test}
filter=${TESTS:-.}
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
rm -f "$out"/*.result

run_one() {
  local name=$1 builds=$2 top=$3 filelist=$4 seed=$5
  shift 5
  case "$builds" in all | "$build") ;; *) return 0 ;; esac
  local log=$out/$name.log
  if timeout "${TEST_TIMEOUT:-900}" "$root/tools/sim.sh" "$filelist" "$top" "$seed" "$out/$name.build" ${SIM_DEFINES:-} "$@" >"$log" 2>&1 \
      && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name" >"$out/$name.result"
  else
    echo "FAIL $name" >"$out/$name.result"
  fi
}
export -f run_one
build=${BUILD:-full}
export root out build

cat "$root"/dv/*/tests.list 2>/dev/null | sed -e 's/#.*//' -e '/^[[:space:]]*$/d' | grep -E -- "$filter" \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

known=$(sed -e 's/#.*//' "$root/dv/known_issues.list" 2>/dev/null | awk 'NF {print $1}')
passed=0
failed=0
known_failed=0
for result in "$out"/*.result; do
  [ -e "$result" ] || continue
  read -r verdict name <"$result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qx "$name" <<<"$known"; then
    known_failed=$((known_failed + 1))
    echo "known issue: $name failed (log $out/$name.log)"
  else
    failed=$((failed + 1))
    echo "FAILED: $name (log $out/$name.log)"
  fi
done
echo "test: $passed passed, $failed failed, $known_failed known issues"
[ "$failed" -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
