#!/usr/bin/env bash
# Line and branch coverage of the RTL: every test of both builds in
# Verilator, merged with verilator_coverage and reported per RTL file and in
# all.
# usage: dv/coverage.sh [TEST_REGEX]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
filter=${1:-.}
out=${COVERAGE_OUT:-$root/build/coverage}
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1800}
mkdir -p "$out"
# A run of every test starts afresh. A run of some tests replaces only
# their results, so that a test can be run again and merged with the rest.
[ "$filter" = . ] && rm -f "$out"/*/*.result "$out"/*/*.dat "$out"/*/*.log

# Tests left out, with the reason, one per line: NAME REASON
skipped=$root/dv/coverage_skip.list

# One Verilator model per build, top and file list, then that model's tests
# in list order. Verilator's line coverage also places a point on each side
# of every if and case, which verilator_coverage reports as branch coverage.
# The C++ is compiled without optimization, which builds several times
# faster and is fast enough for these tests. A model newer than every source
# and the options is used again.
model_tests() {
  local build=$1 top=$2 filelist=$3 dir defines=() line
  dir=$out/$build/model_${top}_$(basename "$(dirname "$filelist")")
  [ "$build" = min ] && defines=(+define+CZ_NO_AMO +define+CZ_NO_IOP +define+CZ_NO_FT)
  mkdir -p "$dir"
  if [ -x "$dir/V$top" ] && [ -z "$(find rtl dv -newer "$dir/V$top" -name '*.s[vh]*' -print -quit)" ]; then
    echo "model $top of the $build build is up to date"
  elif ! verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      -f "$filelist" +incdir+rtl/common "${defines[@]}" \
      --top-module "$top" --Mdir "$dir/obj" -o "../V$top" >"$dir/build.log" 2>&1; then
    echo "no model for $top in the $build build (log $dir/build.log)"
  fi
  grep -E "^[^ ]+ [^ ]+ $top $filelist " "$out/$build/tests" | while read -r line; do
    # shellcheck disable=SC2086
    run_test "$build" $line
  done
}

# One test; a test passes as in the simulator flow, by exit 0 and TEST PASSED
run_test() {
  local build=$1 name=$2 top=$4 filelist=$5 seed=$6 dir extra=()
  shift 6
  dir=$out/$build/model_${top}_$(basename "$(dirname "$filelist")")
  for arg in "$@"; do
    [ "$arg" = +random_init ] && extra=(+verilator+rand+reset+2)
  done
  if timeout "$limit" "$dir/V$top" +verilator+seed+"$seed" "${extra[@]}" "$@" \
      +verilator+coverage+file+"$out/$build/$name.dat" >"$out/$build/$name.log" 2>&1 \
      && grep -q '^TEST PASSED' "$out/$build/$name.log"; then
    echo "PASS $name" >"$out/$build/$name.result"
  else
    echo "FAIL $name" >"$out/$build/$name.result"
  fi
}
export -f model_tests run_test
export out limit

for build in full min; do
  mkdir -p "$out/$build"
  # SEEDS=N adds NAME.s1 to NAME.sN with the listed seed plus 1000 * i, as
  # in the simulator flow
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/*/tests.list | grep -E -- "$filter" | awk -v b="$build" \
    -v skip="$(awk '!/^#/ && NF {print $1}' "$skipped" 2>/dev/null | tr '\n' ' ')" -v seeds="${SEEDS:-0}" \
    'BEGIN {if (seeds !~ /^[0-9]+$/) {print "SEEDS must be a count of seeds" >"/dev/stderr"; exit 1}
            n = split(skip, s, " "); for (i = 1; i <= n; i++) left[s[i]]}
     ($2 == "all" || $2 == b) && !($1 in left) {$1 = $1; print; name = $1; seed = $5
       for (i = 1; i <= seeds; i++) {$1 = name ".s" i; $5 = seed + 1000 * i; print}}' >"$out/$build/tests"
  awk '{print $1}' "$out/$build/tests" | while read -r name; do
    rm -f "$out/$build/$name.result" "$out/$build/$name.dat" "$out/$build/$name.log"
  done
done
for build in full min; do
  awk -v b="$build" '{print b, $3, $4}' "$out/$build/tests" | sort -u
done | xargs -P "$jobs" -L 1 bash -c 'model_tests "$@"' _

# Tally of the runs. As in the simulator flow, a failure of a test named in
# dv/known_issues.list is shown but not counted.
known=$(sed -e 's/#.*//' dv/known_issues.list 2>/dev/null | awk 'NF {print $1}')
passed=0
failed=0
for result in "$out"/*/*.result; do
  [ -e "$result" ] || continue
  read -r verdict name <"$result"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -qx "$name" <<<"$known"; then
    echo "known issue: $name failed (log ${result%.result}.log)"
  else
    failed=$((failed + 1))
    echo "FAILED: $name (log ${result%.result}.log)"
  fi
done

# Merge, keep the RTL's points and report each file and the whole RTL.
# Verilator keys a point by the parameter set of its module and by one
# instance of it, so the same line of a router at K=2 and at K=4 would count
# as two points. Both names are taken out of the keys first, so that a line
# or branch counts as covered when any test in any configuration reaches it.
rm -rf "$out/points"
mkdir -p "$out/points"
for dat in "$out"/*/*.dat; do
  LC_ALL=C sed -e $'s/\x01page\x02\\([^\x01]*\\)__[^\x01]*/\x01page\x02\\1/' -e $'s/\x01h\x02[^\x01\']*//' \
    "$dat" >"$out/points/$(basename "$(dirname "$dat")")_$(basename "$dat")"
done
verilator_coverage --write "$out/merged.dat" "$out"/points/*.dat || exit 1
grep -v $'\x01f\x02rtl/' "$out/merged.dat" | grep -v "^C '" >"$out/header.dat"
rtl_files=$(grep -ao $'\x01f\x02rtl/[^\x01]*' "$out/merged.dat" | cut -c4- | sort -u)
{
  printf '%-34s %17s %17s\n' file line branch
  for file in $rtl_files total; do
    if [ "$file" = total ]; then
      pattern=$'\x01f\x02rtl/'
    else
      pattern=$'\x01f\x02'"$file"$'\x01'
    fi
    { cat "$out/header.dat"; grep -aF "$pattern" "$out/merged.dat"; } >"$out/part.dat"
    verilator_coverage --report summary "$out/part.dat" | awk -v f="${file#rtl/}" '
      {type = $1; sub(/^[^:]*: */, ""); gsub(/ /, "")} type == "line" {line = $0} type == "branch" {branch = $0}
      END {printf "%-34s %17s %17s\n", f, line ~ /\(0\/0\)/ ? "-" : line, branch ~ /\(0\/0\)/ ? "-" : branch}'
  done
} | tee "$out/summary.txt"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null
echo "coverage: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
