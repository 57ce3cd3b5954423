#!/usr/bin/env bash
# Line and branch coverage of the RTL from every test of both builds in
# Verilator, then the plan's cover points from both simulators.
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

# One Verilator model per build, top and file list. Verilator's line
# coverage also places a point on each side of every if and case, which
# verilator_coverage reports as branch coverage. The C++ is compiled without
# optimization, which builds several times faster and is fast enough for
# these tests. A model newer than every source and the options is used
# again.
build_model() {
  local build=$1 top=$2 filelist=$3 dir defines=()
  dir=$out/$build/model_${top}_$(basename "$(dirname "$filelist")")
  [ "$build" = min ] && defines=(+define+CZ_NO_AMO +define+CZ_NO_IOP +define+CZ_NO_FT)
  mkdir -p "$dir"
  if [ -x "$dir/V$top" ] && [ -z "$(find rtl dv -newer "$dir/V$top" \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) -print -quit)" ]; then
    echo "model $top of the $build build is up to date"
  elif ! verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      -f "$filelist" +incdir+rtl/common "${defines[@]}" \
      --top-module "$top" --Mdir "$dir/obj" -o "../V$top" >"$dir/build.log" 2>&1; then
    rm -f "$dir/V$top"
    echo "no model for $top in the $build build (log $dir/build.log)"
  fi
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
export -f build_model run_test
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
# Models first, then every test on its own, the top-level testbenches first
# in both steps because they take longest
for build in full min; do
  awk -v b="$build" '{print b, $3, $4}' "$out/$build/tests" | sort -u
done | awk '{print ($2 ~ /^tb_top/ ? 0 : 1), $0}' | sort -s -k1,1n | cut -d' ' -f2- \
  | xargs -r -P "$jobs" -L 1 bash -c 'build_model "$@"' _
for build in full min; do
  awk -v b="$build" '{print b, $0}' "$out/$build/tests"
done | awk '{print ($4 ~ /^tb_top/ ? 0 : 1), $0}' | sort -s -k1,1n | cut -d' ' -f2- \
  | xargs -r -P "$jobs" -L 1 bash -c 'run_test "$@"' _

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

# Merge each build's points from its passed tests and report the RTL per
# file, per unit and in all. Only points in rtl/ are kept, because the
# testbenches are not measured. Verilator keys a point by the parameter set
# of its module and by one instance of it, so the same line of a router at
# K=2 and at K=4 would count as two points. Both names are taken out of the
# keys first, so that a line or branch counts as covered when any test in
# any configuration reaches it.
min_percent=90
summary() {
  verilator_coverage --report summary "$1" | awk '
    {type = $1; sub(/^[^:]*: */, ""); gsub(/ /, "")} type == "line" {line = $0} type == "branch" {branch = $0}
    END {printf "%17s %17s\n", line ~ /\(0\/0\)/ ? "-" : line, branch ~ /\(0\/0\)/ ? "-" : branch}'
}
unit_of() {
  sed -E -e 's#^rtl/(common|ram|top)/.*#\1#' -e 's#^rtl/io/.*#iop#' -e 's#^rtl/net/cz_route\.sv#rtr#' \
    -e 's#^rtl/coh/cz_dir.*#home#' -e 's#^rtl/[a-z]+/cz_([a-z]+)[_.].*#\1#'
}
below=0
for build in full min; do
  dir=$out/$build
  rm -rf "$dir/points"
  mkdir -p "$dir/points"
  for result in "$dir"/*.result; do
    [ -e "$result" ] || continue
    read -r verdict name <"$result"
    [ "$verdict" = PASS ] && [ -s "$dir/$name.dat" ] || continue
    LC_ALL=C sed -e $'s/\x01page\x02\\([^\x01]*\\)__[^\x01]*/\x01page\x02\\1/' -e $'s/\x01h\x02[^\x01\']*//' \
      "$dir/$name.dat" >"$dir/points/$name.dat"
  done
  if ! ls "$dir"/points/*.dat >/dev/null 2>&1 || ! verilator_coverage --write "$dir/merged.dat" "$dir"/points/*.dat; then
    echo "FAIL no coverage of the $build build"
    below=$((below + 1))
    continue
  fi
  grep -av $'\x01f\x02rtl/' "$dir/merged.dat" | grep -av "^C '" >"$dir/header.dat"
  grep -ao $'\x01f\x02rtl/[^\x01]*' "$dir/merged.dat" | cut -c4- | sort -u >"$dir/files.txt"
  {
    echo "$build build"
    printf '%-34s %17s %17s\n' file line branch
    while read -r file; do
      { cat "$dir/header.dat"; grep -aF $'\x01f\x02'"$file"$'\x01' "$dir/merged.dat"; } >"$dir/part.dat"
      printf '%-34s %s\n' "${file#rtl/}" "$(summary "$dir/part.dat")"
    done <"$dir/files.txt"
    echo
    printf '%-34s %17s %17s\n' unit line branch
    for unit in $(unit_of <"$dir/files.txt" | sort -u); do
      cat "$dir/header.dat" >"$dir/part.dat"
      while read -r file; do
        [ "$(unit_of <<<"$file")" = "$unit" ] && grep -aF $'\x01f\x02'"$file"$'\x01' "$dir/merged.dat" >>"$dir/part.dat"
      done <"$dir/files.txt"
      printf '%-34s %s\n' "$unit" "$(summary "$dir/part.dat")"
    done
    { cat "$dir/header.dat"; grep -aF $'\x01f\x02rtl/' "$dir/merged.dat"; } >"$dir/part.dat"
    printf '%-34s %s\n' "all RTL" "$(summary "$dir/part.dat")"
    echo
  } | tee "$dir/summary.txt"
  verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" >/dev/null

  # The build's whole RTL must reach the threshold in lines and in branches
  total=$(awk '$1 == "all" {print $3, $4}' "$dir/summary.txt")
  for kind in line branch; do
    figure=$(awk -v k="$kind" '{print (k == "line") ? $1 : $2}' <<<"$total")
    percent=${figure%%%*}
    if ! [[ $percent =~ ^[0-9.]+$ ]] || awk -v p="$percent" -v m="$min_percent" 'BEGIN {exit !(p < m)}'; then
      echo "FAIL $build build: $kind coverage ${figure:-missing}, below $min_percent%"
      below=$((below + 1))
    fi
  done
done

# Cover points, unless the caller reads them after the simulator's tests
points=0
if [ "${COVER_POINTS:-1}" = 1 ] && ! dv/cover_points.sh "$out"; then
  points=1
fi
echo "coverage: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ] && [ "$below" -eq 0 ] && [ "$points" -eq 0 ]
