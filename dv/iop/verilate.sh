#!/usr/bin/env bash
# Build the I/O port testbench with Verilator and run the tests of
# dv/iop/tests.list whose line matches TESTS (a regex, default all), with the
# listed seed. With COVERAGE=1 the build counts lines and branches and each
# run writes its coverage file beside its log.
# usage: dv/iop/verilate.sh [OUT_DIR]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${1:-build/iop_verilator}
filter=${TESTS:-.}
mkdir -p "$out"

cov=()
if [ "${COVERAGE:-0}" = 1 ]; then
  cov=(--coverage-line --coverage-user)
fi
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "${cov[@]}" \
    --top-module tb_iop -f dv/iop/tb.f -Mdir "$out/obj" -o tb_iop -j 2 >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "verilator: build failed"
  exit 1
fi

passed=0
failed=0
while read -r name _builds _top _filelist seed args; do
  log=$out/$name.log
  # shellcheck disable=SC2086
  if "$out/obj/tb_iop" +verilator+seed+"$seed" +verilator+rand+reset+2 $args \
      +verilator+coverage+file+"$out/$name.dat" >"$log" 2>&1 && grep -q '^TEST PASSED' "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAILED: $name (log $log)"
  fi
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/iop/tests.list | grep -E -- "$filter")
echo "verilator: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
