#!/usr/bin/env bash
# CI: lint, structural check and tests of both builds, proofs, mutants,
# coverage and cover points, with one closing tally. Every check counts, and
# a check that cannot run is a failure.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/ci
rm -rf "$out"
mkdir -p "$out"
passed=0
failed=0
start=$SECONDS

# Processor time of a shell's finished children, in seconds
cpu_seconds() {
  awk -v tick="$(getconf CLK_TCK)" '{sub(/^.*\) /, ""); printf "%.0f\n", ($14 + $15) / tick}' "/proc/$1/stat"
}

# Run a command with its output in NAME.log, and keep its wall and processor
# seconds
timed() {
  local name=$1 begin=$SECONDS self=$BASHPID cpu status
  shift
  cpu=$(cpu_seconds "$self")
  "$@" >"$out/$name.log" 2>&1
  status=$?
  echo "$((SECONDS - begin))" >"$out/$name.seconds"
  echo "$(($(cpu_seconds "$self") - cpu))" >"$out/$name.cpu"
  return "$status"
}

check() {
  local name=$1
  if timed "$@"; then
    echo PASS >"$out/$name.result"
  else
    echo FAIL >"$out/$name.result"
  fi
}

# Count a check that ran in the background
add_check() {
  local name=$1
  if [ "$(cat "$out/$name.result" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name ($(cat "$out/$name.seconds") s)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log $out/$name.log)"
    tail -n 20 "$out/$name.log"
  fi
}

# Add a runner's "N passed, N failed" tally to ours
add_tally() {
  local name=$1 log=$2 pattern=$3
  local tally
  tally=$(grep -E "^$pattern: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  if [ -z "$tally" ]; then
    failed=$((failed + 1))
    echo "FAIL $name: no tally"
    tail -n 20 "$log"
    return
  fi
  echo "$name $tally"
  local p f
  p=$(sed -E "s/^$pattern: ([0-9]+) passed.*/\\1/" <<<"$tally")
  f=$(sed -E "s/^$pattern: [0-9]+ passed, ([0-9]+) failed.*/\\1/" <<<"$tally")
  passed=$((passed + p))
  failed=$((failed + f))
  if [ "$p" -eq 0 ]; then
    failed=$((failed + 1))
    echo "FAIL $name: nothing passed"
  fi
}

# Where each test runs. CI runs a test once where that is enough: in
# Verilator, whose run also gives its coverage, unless Verilator cannot
# build its testbench (dv/coverage_skip.list). The unit testbenches that
# bind a checker of a proved property (dv/sva) or run a proof harness
# (formal/) also run in the simulator, so that those checkers still run in
# both, and so do the tests of dv/simulator_also.list. make test and make
# coverage outside CI run every test in both.
#
# A testbench of whole fabrics (dv/top, dv/sock) with fewer than eight tests
# of one file list in a build gets an unoptimized Verilator model (see
# dv/coverage.sh), which takes longer to build and run than those tests take
# in the simulator, so CI runs them there only. A two-socket model holds two
# fabrics and took 805 s (2 by 2) and 1,279 s (3 by 3) of processor time to
# build at -O1, so a two-socket testbench needs twelve tests to run them in
# Verilator. The 27 tests of the 2 by 2 one then took 749 s there, and a
# passed test ran two to three times faster than in the simulator. Those
# simulator figures were taken before its build threads were capped (see
# SIM_THREADS below), which took a third to a half off the processor time
# of the smaller tests, so the balance may have moved.
few_tests=8
few_sock_tests=12
if ! simulator_also=$(sed -e 's/#.*//' dv/simulator_also.list | awk 'NF {print $1}'); then
  echo "0 passed, 1 failed"
  exit 1
fi
for build in full min; do
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/*/tests.list | awk -v b="$build" '$2 == "all" || $2 == b {print $1, $3, $4}' \
    | awk -v skip="$(sed -e 's/#.*//' dv/coverage_skip.list | awk 'NF {print $1}' | tr '\n' ' ')" -v few="$few_tests" \
      -v few_sock="$few_sock_tests" '
      BEGIN {n = split(skip, word, " "); for (i = 1; i <= n; i++) left[word[i]]}
      {name[NR] = $1; top[NR] = $2; list[NR] = $3; if (!($1 in left)) count[$2, $3]++}
      END {for (i = 1; i <= NR; i++) {
        if (name[i] in left) where = "simulator"
        else if (list[i] ~ /^dv\/top\// && count[top[i], list[i]] < few) where = "simulator"
        else if (list[i] ~ /^dv\/sock\// && count[top[i], list[i]] < few_sock) where = "simulator"
        else where = "verilator " list[i]
        print name[i], where}}' \
    | while read -r name where filelist; do
      if [ "$where" = simulator ]; then
        echo "$build $name" >>"$out/simulator.list"
        continue
      fi
      echo "$build $name" >>"$out/verilator.list"
      if grep -qx "$name" <<<"$simulator_also" \
        || { [[ $filelist != dv/top/* ]] && grep -qE '^[[:space:]]*(dv/sva|formal)/' "$filelist" 2>/dev/null; }; then
        echo "$build $name" >>"$out/simulator.list"
      fi
    done
done
touch "$out/simulator.list" "$out/verilator.list"

# Cores and memory. The proofs run up to three solvers and the lints one.
# The simulator's tests of the two builds get three jobs and two on eight
# cores, in proportion to their processor time. Coverage gets a job for
# every core but one at a lower priority, so it takes what the others leave
# and most of the machine once they are done. Memory stays under about
# 20 GB: the 8 by 8 simulations take up to 2 GB each, a compiler of a
# top-level Verilator model up to 1.6 GB and a proof about 1 GB. On fewer
# than eight cores every check shares fewer cores, so the wall-clock
# limits below are doubled there.
cores=$(nproc)
coverage_jobs=$((cores > 4 ? cores - 1 : 2))
full_jobs=$((cores > 4 ? cores * 3 / 8 : 2))
min_jobs=$((cores > 4 ? cores / 4 : 1))
mutant_jobs=$((full_jobs + min_jobs))
scale=$((cores >= 8 ? 1 : 2))
background=()

# One thread for every simulator run, because CI keeps every core busy with
# jobs of its own. In six comparisons one thread took 4% more processor time
# than the default once, the same once and less in the others, often under
# half, in about the same wall time. Below the 7 by 7 and 8 by 8 fabrics
# the same cap holds the threads that build a test's code while it runs,
# which the simulator does again on every run: ten tests then took 110
# processor-seconds over two runs on 6 busy cores, where one simulating
# thread alone took 205. The large fabrics ran slower with it.
export SIM_THREADS=${SIM_THREADS:-1}

# Every listed test named in the verification plan
check plan_tests dv/plan_tests.sh

# Longest first: coverage, whose top-level models take longest to build,
# the proofs, then the lints and structural checks, which take a minute or
# two each. The proofs get 40 minutes, and a proof still running then
# fails. Coverage gets 90 minutes and each lint 20. On two cores coverage
# took 81 minutes, so there it gets 110, which still ends it by name
# before the whole run's 120. The cover points are checked once the
# simulator's tests and coverage are both done.
check coverage timeout "${COVERAGE_LIMIT:-$((scale > 1 ? 6600 : 5400))}" nice -n 10 \
  env JOBS=$coverage_jobs COVER_POINTS=0 COVERAGE_TESTS="$root/$out/verilator.list" \
  KNOWN_TIMEOUT="${KNOWN_TIMEOUT:-$((60 * scale))}" make coverage &
coverage=$!
check formal timeout "${FORMAL_LIMIT:-$((2400 * scale))}" \
  env FORMAL_TASK_LIMIT="${FORMAL_TASK_LIMIT:-$((2300 * scale))}" make formal &
background+=($!)
{
  for build in full min; do
    check "lint_$build" timeout $((1200 * scale)) make lint BUILD=$build
    check "elab_$build" timeout $((1200 * scale)) make elab BUILD=$build
  done
} &
background+=($!)

# Tests listed as known issues fail on the design as it stands, and a
# two-socket test that hangs runs until every request's time-out, so CI gives
# them 1 minute each (2 on fewer cores) in either simulator. They still run,
# and their results are shown. Note that the simulator goes on after a
# failed check, so a known issue there mostly runs its whole minute, where
# Verilator stops at the first error.
#
# Longest tests of the last measured run, longest first (NAME.seconds in
# each build's test folder). Beside coverage and the proofs the 8 by 8
# tests take up to twice their time on a quiet machine, so the wall-clock
# limit of a test is 30 minutes here, an hour on fewer cores. A hang still
# fails sooner, by the testbench's cycle watchdog.
slow_tests="top_hot_k8 top_die56_reset_k8 top_die56_k8 top_die56_errors_k8 top_chain_hops_k7 top_paths_k7
  mesh8_reset mesh8_stream mesh8_throughput top_smoke_k8 mesh8_random mesh8_unreach mesh8_transpose
  mesh8_latency ft_random_k8 top_amo_contention_k8 top_dma_column0_k8 sock_stream_read_k8 sock_one_k3
  sock_both_stream_k3 sock_tile_k1_k3"
declare -A tests
declare -A jobs=([full]=$full_jobs [min]=$min_jobs)
for build in full min; do
  TEST_NAMES="$root/$out/simulator.list" TEST_FIRST="$slow_tests" TEST_TIMEOUT=${TEST_TIMEOUT:-$((1800 * scale))} \
    KNOWN_TIMEOUT=${KNOWN_TIMEOUT:-$((60 * scale))} \
    JOBS=${jobs[$build]} timed "test_$build" make test BUILD=$build &
  tests[$build]=$!
done
for build in full min; do
  wait "${tests[$build]}"
  grep -E '^(FAILED|known issue):' "$out/test_$build.log"
  add_tally "test_$build" "$out/test_$build.log" test
done
for build in full min; do
  echo "longest tests of $build:" $(for f in "build/$build/test"/*.seconds; do echo "$(cat "$f") $(basename "$f" .seconds)"; done | sort -rn | head -n 5 | awk '{printf "%s %ss, ", $2, $1}')
done
echo "tests done after $((SECONDS - start)) s"

JOBS=$mutant_jobs timed mutants dv/mutants/run.sh
grep -E 'surviv|no test|gone|does not build' "$out/mutants.log" | head -n 20
add_tally mutants "$out/mutants.log" mutants
echo "mutants done after $((SECONDS - start)) s"

# Coverage counts one per test, as the tests do, and once more for its
# figures, which fail under the threshold
wait "$coverage"
grep -E '^(FAILED:|known issue:|FAIL |no model|time:)' "$out/coverage.log"
add_tally coverage_tests "$out/coverage.log" coverage
echo "coverage done after $((SECONDS - start)) s"
check cover_points dv/cover_points.sh "${COVERAGE_OUT:-build/coverage}"
grep -E '^(cover points|counted but)|NOT HIT' "$out/cover_points.log"

wait "${background[@]}"
for name in lint_full lint_min elab_full elab_min formal plan_tests coverage cover_points; do
  add_check "$name"
done

# Wall and processor seconds of every check. The checks run side by side,
# so their wall times overlap.
echo "time of each check (wall s, processor s):"
for name in coverage formal test_full test_min mutants lint_full lint_min elab_full elab_min plan_tests cover_points; do
  printf '  %-13s %6s %7s\n' "$name" "$(cat "$out/$name.seconds" 2>/dev/null || echo -)" "$(cat "$out/$name.cpu" 2>/dev/null || echo -)"
done
for build in full min; do
  echo "tests of $build in CI: $(grep -c "^$build " "$out/simulator.list") in the simulator, $(grep -c "^$build " "$out/verilator.list") in Verilator"
done

echo "CI took $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
