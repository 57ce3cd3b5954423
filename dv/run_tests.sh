#!/usr/bin/env bash
# Run every test listed in dv/*/tests.list, in parallel, and tally them.
# A line of a list: NAME BUILDS TOP FILELIST SEED [+plusarg ...], where BUILDS
# is full, min or all.
# A test passes when the simulator exits 0 and its log ends with TEST PASSED.
# Tests named in dv/known_issues.list still run; their failures are shown but
# not counted as failures. KNOWN_TIMEOUT, when set, is their wall-clock limit
# in seconds instead of TEST_TIMEOUT. Each test's wall time goes to NAME.seconds,
# and its wall, user and system seconds to NAME.time.
# SEEDS=N runs every selected line N more times as NAME.s1 to NAME.sN, with
# the listed seed plus 1000 * i. With SEEDS_FROM=M only NAME.sM to NAME.sN
# run, without the listed seed, to go on from an earlier sweep.
# TEST_NAMES=FILE runs only the tests of this build named in FILE, one
# "BUILD NAME" a line.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=${TEST_OUT:-$root/build/test}
filter=${TESTS:-.}
names=${TEST_NAMES:-}
jobs=${JOBS:-$(nproc)}
seeds=${SEEDS:-0}
seeds_from=${SEEDS_FROM:-0}
if ! [[ $seeds =~ ^[0-9]+$ && $seeds_from =~ ^[0-9]+$ ]]; then
  echo "SEEDS must be a count of seeds and SEEDS_FROM a seed number, not '$seeds' and '$seeds_from'" >&2
  exit 1
fi
if [ -n "$names" ] && [ ! -r "$names" ]; then
  echo "no list of test names at $names" >&2
  exit 1
fi
mkdir -p "$out"
rm -f "$out"/*.result "$out"/*.seconds "$out"/*.time

run_one() {
  local name=$1 builds=$2 top=$3 filelist=$4 seed=$5
  shift 5
  case "$builds" in all | "$build") ;; *) return 0 ;; esac
  local log=$out/$name.log start=$SECONDS limit=${TEST_TIMEOUT:-900}
  if [ -n "${KNOWN_TIMEOUT:-}" ] && grep -qx "$name" <<<"$known"; then
    limit=$KNOWN_TIMEOUT
  fi
  local status TIMEFORMAT='%R %U %S'
  { time timeout "$limit" "$root/tools/sim.sh" "$filelist" "$top" "$seed" "$out/$name.build" ${SIM_DEFINES:-} "$@" >"$log" 2>&1; } \
    2>"$out/$name.time"
  status=$?
  if [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name" >"$out/$name.result"
  else
    echo "FAIL $name" >"$out/$name.result"
  fi
  echo "$((SECONDS - start))" >"$out/$name.seconds"
}

# One line of a list, split on blanks only. xargs would take quotes and
# backslashes in a plusarg as its own syntax, and with -L it would join a
# line that ends in a blank to the next one.
run_line() {
  local fields
  read -r -a fields <<<"$1"
  run_one "${fields[@]}"
}
export -f run_one run_line
build=${BUILD:-full}
known=$(sed -e 's/#.*//' "$root/dv/known_issues.list" 2>/dev/null | awk 'NF {print $1}')
export root out build known

# Tests named in TEST_FIRST start first, in that order, so that the longest
# ones do not start last
cat "$root"/dv/*/tests.list 2>/dev/null | sed -e 's/#.*//' -e '/^[[:space:]]*$/d' | grep -E -- "$filter" \
  | awk -v names="$names" -v build="$build" 'BEGIN {if (names == "") all = 1
        else while ((getline line <names) > 0) if (split(line, word, " ") == 2 && word[1] == build) keep[word[2]]}
      all || $1 in keep' \
  | awk -v first="${TEST_FIRST:-}" 'BEGIN {n = split(first, name, " "); for (i = 1; i <= n; i++) rank[name[i]] = i}
      $1 in rank {head[rank[$1]] = $0; next}
      {tail[++t] = $0}
      END {for (i = 1; i <= n; i++) if (i in head) print head[i]; for (i = 1; i <= t; i++) print tail[i]}' \
  | awk -v seeds="$seeds" -v from="$seeds_from" '{if (from == 0) print; name = $1; seed = $5
      for (i = (from > 0 ? from : 1); i <= seeds; i++) {$1 = name ".s" i; $5 = seed + 1000 * i; print}}' \
  | tee "$out/selected.list" \
  | xargs -d '\n' -n 1 -P "$jobs" bash -c 'run_line "$1"' _

# A selected test of this build that left no result failed to run
awk -v b="$build" '$2 == "all" || $2 == b {print $1}' "$out/selected.list" | while read -r name; do
  [ -e "$out/$name.result" ] || echo "FAIL $name" >"$out/$name.result"
done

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
