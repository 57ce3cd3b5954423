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

check() {
  local name=$1 begin=$SECONDS
  shift
  if "$@" >"$out/$name.log" 2>&1; then
    echo PASS >"$out/$name.result"
  else
    echo FAIL >"$out/$name.result"
  fi
  echo "$((SECONDS - begin))" >"$out/$name.seconds"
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

# Cores: the proofs run up to three solvers and the lints one. The
# simulator's tests of the two builds get three jobs and two, in
# proportion to their processor time. Coverage gets a job for every core
# but one at a lower priority, so it takes what the others leave and most
# of the machine once they are done. Memory stays under about 20 GB: the
# 8 by 8 simulations take up to 2 GB each, a compiler of a top-level
# Verilator model up to 1.6 GB and a proof about 1 GB.
cores=$(nproc)
coverage_jobs=$((cores > 4 ? cores - 1 : 2))
full_jobs=$((cores > 4 ? cores * 3 / 8 : 1))
min_jobs=$((cores > 4 ? cores / 4 : 1))
test_jobs=$((full_jobs + min_jobs))
background=()

# Every listed test named in the verification plan
check plan_tests dv/plan_tests.sh

# Longest first: coverage, whose top-level models take longest to build,
# the proofs, then the lints and structural checks, which take a minute or
# two each. The proofs get 40 minutes, and a proof still running then
# fails. Coverage gets 90 minutes and each lint 20. The cover points are
# checked once the simulator's tests and coverage are both done.
check coverage timeout "${COVERAGE_LIMIT:-5400}" nice -n 10 env JOBS=$coverage_jobs COVER_POINTS=0 make coverage &
coverage=$!
check formal timeout "${FORMAL_LIMIT:-2400}" make formal &
background+=($!)
{
  for build in full min; do
    check "lint_$build" timeout 1200 make lint BUILD=$build
    check "elab_$build" timeout 1200 make elab BUILD=$build
  done
} &
background+=($!)

# Longest tests of the last measured run, longest first (NAME.seconds in
# each build's test folder). Beside coverage and the proofs the 8 by 8
# tests take up to twice their time on a quiet machine, so the wall-clock
# limit of a test is 30 minutes here. A hang still fails sooner, by the
# testbench's cycle watchdog.
slow_tests="top_hot_k8 top_die56_reset_k8 top_die56_k8 top_die56_errors_k8 top_chain_hops_k7 top_paths_k7
  top_random_bp_k3 mesh8_reset mesh8_stream mesh8_throughput top_smoke_k8 mesh8_random top_reset_mid_k2
  mesh8_unreach mesh8_transpose mesh8_latency top_random_k2 ft_random_k8 top_axi_err_k2
  top_amo_contention_k8 top_dma_column0_k8"
declare -A tests
declare -A jobs=([full]=$full_jobs [min]=$min_jobs)
for build in full min; do
  TEST_FIRST="$slow_tests" TEST_TIMEOUT=${TEST_TIMEOUT:-1800} JOBS=${jobs[$build]} \
    make test BUILD=$build >"$out/test_$build.log" 2>&1 &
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

JOBS=$test_jobs dv/mutants/run.sh >"$out/mutants.log" 2>&1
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

echo "CI took $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
