#!/usr/bin/env bash
# Lint, structural check and tests of both builds, and the mutants, with one
# closing tally. Every check counts: a check that cannot run is a failure.
# The longest jobs start first. Verilator's lint of the 8 by 8 mesh takes
# minutes on one core for each build, so the lints run in the background,
# and the tests of the two builds share the other cores, each with its
# longest tests first.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/ci
rm -rf "$out"
mkdir -p "$out"
passed=0
failed=0

check() {
  local name=$1
  shift
  if "$@" >"$out/$name.log" 2>&1; then
    echo PASS >"$out/$name.result"
  else
    echo FAIL >"$out/$name.result"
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

# The two 8 by 8 lints take about 6 GB each, so they run one after the
# other to leave memory for the tests beside them
background=()
declare -A tests
{
  for build in full min; do
    check "lint_$build" make lint BUILD=$build
  done
} &
background+=($!)
for build in full min; do
  check "elab_$build" make elab BUILD=$build &
  background+=($!)
done

# Longest tests of the last measured run, longest first (NAME.seconds in
# each build's test folder), then the 8 by 8 fabric tests added since
slow_tests="top_hot_k8 top_random_bp_k3 mesh8_reset mesh8_stream mesh8_throughput top_smoke_k8 mesh8_random
  top_reset_mid_k2 mesh8_unreach mesh8_transpose mesh8_latency top_random_k2 ft_random_k8 top_axi_err_k2
  top_amo_contention_k8 top_dma_column0_k8"
jobs=$(($(nproc) > 4 ? $(nproc) - 2 : 2))
for build in full min; do
  TEST_FIRST="$slow_tests" JOBS=$(((jobs + 1) / 2)) make test BUILD=$build >"$out/test_$build.log" 2>&1 &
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

JOBS=$jobs dv/mutants/run.sh >"$out/mutants.log" 2>&1
grep -E 'surviv|no test|gone|does not build' "$out/mutants.log" | head -n 20
add_tally mutants "$out/mutants.log" mutants

wait "${background[@]}"
for build in full min; do
  for step in lint elab; do
    name=${step}_$build
    if [ "$(cat "$out/$name.result" 2>/dev/null)" = PASS ]; then
      passed=$((passed + 1))
      echo "PASS $name"
    else
      failed=$((failed + 1))
      echo "FAIL $name (log $out/$name.log)"
      tail -n 20 "$out/$name.log"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
