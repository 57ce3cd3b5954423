#!/usr/bin/env bash
# Line and branch coverage of the RTL from every test of both builds in
# Verilator, then the plan's cover points from both simulators.
# usage: dv/coverage.sh [TEST_REGEX]
# COVERAGE_TESTS=FILE runs only the tests named in FILE, one "BUILD NAME" a
# line.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${COVERAGE_OUT:-$root/build/coverage}
jobs=${JOBS:-2}
limit=${TEST_TIMEOUT:-1800}
skipped=$root/dv/coverage_skip.list
names=${COVERAGE_TESTS:-}
if [ -n "$names" ] && [ ! -r "$names" ]; then
  echo "no list of test names at $names"
  exit 1
fi
mkdir -p "$out/models"

# Options of every model. Verilator's line coverage also places a point on
# each side of every if and case, which verilator_coverage reports as branch
# coverage. The C++ is compiled without optimization, which builds about
# twice as fast as -O1. A top-level model that runs many tests compiles its
# per-cycle code with -O1 (MODEL_OPT below), because its tests then run
# about three times faster. On the 3 by 3 model, -O0 by clang took 459
# processor-seconds to build where -O1 by g++ took 893, but its tests ran
# four to five times slower (top_coarse_k3 82 s instead of 16 s), so its
# eleven tests would have taken about 1,500 s instead of 330.
#
# Verilator's own library (OPT_GLOBAL) is compiled at -O2 in every model.
# It is built once, in 30 processor-seconds, and with it two tests of the
# 3 by 3 top-level model took 23% less processor time and three tests of
# the unoptimized link layer model 32% less, with the same counts.
options=(--main --exe --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique +incdir+rtl/common)
library_opt=-O2
compile=(OPT_FAST="${MODEL_OPT:--O0}" OPT_SLOW=-O0 OPT_GLOBAL=$library_opt)
optimized_tests=8

# Testbenches of whole fabrics: the one-socket top level and the two-socket
# testbenches, one for each mesh size
fabric_tops='^tb_(top|sock_k[0-9])'

# Compilers. An unoptimized top-level model is compiled by clang where it
# is installed, which took 58% of g++'s processor time on the 2 by 2 model,
# for tests that ran 15% slower. Every other model stays with g++, because
# clang spends minutes on the coroutines that Verilator makes of the
# testbenches' tasks: over six minutes at -O1 on the top-level testbench's
# classes, and 276 s where g++ took 47 s on the whole agent model at -O0.
# Verilator's flags for clang are set here, because its makefiles carry
# those of the compiler it was built with. Note that the two compilers'
# models give slightly different counts: on one top-level test 42 of 2,143
# points differed, all in the AMO unit's datapath, and none changed between
# hit and missed.
compiler_of() {
  if [ "$1" = -O0 ] && [[ $2 =~ $fabric_tops ]] && [ -n "${COVERAGE_CLANG:-}" ]; then
    echo clang
  else
    echo gcc
  fi
}
compiler=${MODEL_COMPILER:-gcc}
if [ "$compiler" = clang ]; then
  compile+=(CXX="$COVERAGE_CLANG" LINK="$COVERAGE_CLANG" CFG_CXXFLAGS_COROUTINES=-std=gnu++20
    CFG_GCH_IF_CLANG=.gch CFG_CXXFLAGS_PCH_I=-include-pch)
fi

# At -O1 g++ spends most of its time on Verilator's longest functions, so
# an optimized model splits them at 500 statements. This took the 2 by 2
# top-level model's compile from 764 s to 460 s of processor time, and its
# test ran as fast with the same counts.
split=()
[ "${MODEL_OPT:--O0}" = -O1 ] && split=(--output-split-cfuncs 500)

# The testbench is not measured, so Verilator places no point in it. This
# keeps its classes out of the coverage counters, and the RTL, which never
# lies under dv/, is not touched.
testbench_vlt=$out/testbench.vlt
options+=("$testbench_vlt")

defines_of() {
  [ "$1" = min ] && echo +define+CZ_NO_AMO +define+CZ_NO_IOP +define+CZ_NO_FT +define+CZ_NO_SOCK
}

# Verilator's own library is compiled once and copied into each model,
# because it takes longer than most small models do. The models' options
# and so its flags are the same for all.
build_runtime() {
  local dir=${COVERAGE_RUNTIME}_$compiler
  [ -e "$dir/obj/verilated.o" ] && return 0
  rm -rf "$dir"
  mkdir -p "$dir/obj"
  printf '%s\n' 'module cz_cov_runtime;' '  initial #1 $finish;' 'endmodule' >"$dir/cz_cov_runtime.sv"
  if ! { verilator "${options[@]}" --top-module cz_cov_runtime --Mdir "$dir/obj" -o ../Vcz_cov_runtime \
      "$dir/cz_cov_runtime.sv" && make -C "$dir/obj" -f Vcz_cov_runtime.mk "${compile[@]}"; } >"$dir/build.log" 2>&1; then
    rm -f "$dir/obj/verilated.o"
    echo "Verilator's library was not built (log $dir/build.log)"
  fi
}

# A model is named by a hash of its top, options and preprocessed source,
# so a testbench whose source is the same in both builds is built once, and
# a model is built again only when its source or options change. The
# top-level models are split into more C++ files, which compile in parallel
# under the jobs of this script.
build_model() {
  local key=$1 top=$2 filelist=$3 groups=$4 dir
  shift 4
  dir=$out/models/$key
  rm -rf "$dir"
  mkdir -p "$dir/obj"
  # The library's objects are copied after Verilator has written the
  # makefile, or make would take them as older than it
  if ! { verilator "${options[@]}" "${split[@]}" --output-groups "$groups" -f "$filelist" "$@" \
      --top-module "$top" --Mdir "$dir/obj" -o "../V$top" \
      && { cp "${COVERAGE_RUNTIME}_$compiler"/obj/verilated*.[od] "$dir/obj/" 2>/dev/null || :; } \
      && make -C "$dir/obj" -f "V$top.mk" "${compile[@]}"; } >"$dir/build.log" 2>&1; then
    rm -f "$dir/V$top"
    echo "no model for $top ($key, log $dir/build.log)"
  fi

  # A linked model's build folder, up to 800 MB, is not read again
  rm -rf "$dir/obj"
}

# One test; a test passes as in the simulator flow, by exit 0 and TEST PASSED.
# KNOWN_TIMEOUT, when set, limits a test listed as a known issue, as there.
run_test() {
  local build=$1 name=$2 top=$4 filelist=$5 seed=$6 key extra=() limit=$limit
  shift 6
  if [ -n "${KNOWN_TIMEOUT:-}" ] && sed -e 's/#.*//' dv/known_issues.list 2>/dev/null | awk 'NF {print $1}' | grep -qx "$name"; then
    limit=$KNOWN_TIMEOUT
  fi
  key=$(awk -v t="$top" -v f="$filelist" '$1 == t && $2 == f {print $3}' "$out/$build/models")
  for arg in "$@"; do
    [ "$arg" = +random_init ] && extra=(+verilator+rand+reset+2)
  done
  if [ -n "$key" ] && timeout "$limit" "$out/models/$key/V$top" +verilator+seed+"$seed" "${extra[@]}" "$@" \
      +verilator+coverage+file+"$out/$build/$name.dat" >"$out/$build/$name.log" 2>&1 \
      && grep -q '^TEST PASSED' "$out/$build/$name.log"; then
    echo "PASS $name" >"$out/$build/$name.result"
  else
    echo "FAIL $name" >"$out/$build/$name.result"
  fi
}

# The steps run from a makefile that this script writes, which calls it
# back with one of these
TIMEFORMAT='%R %U %S'
case "${1:-}" in
  --runtime)
    build_runtime
    exit 0
    ;;
  --model)
    rm -f "$out/models/$2.time"
    if [ -x "$out/models/$2/V$3" ]; then
      echo "model $3 ($2) is up to date"
    else
      { time build_model "${@:2}" 2>&1; } 2>"$out/models/$2.time"
    fi
    exit 0
    ;;
  --test)
    { time run_test "${@:2}" 2>&1; } 2>"$out/$2/$3.time"
    exit 0
    ;;
esac
filter=${1:-.}
printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' >"$testbench_vlt"
[ "$filter" = . ] && rm -f "$out"/*/*.result "$out"/*/*.dat "$out"/*/*.log "$out"/*/*.time
start=$SECONDS

# Processor time of this script's finished children, in seconds
cpu_seconds() {
  awk -v tick="$(getconf CLK_TCK)" '{printf "%.0f\n", ($16 + $17) / tick}' /proc/$$/stat
}

# Tests left out, with the reason, one per line: NAME REASON
for build in full min; do
  mkdir -p "$out/$build"
  # SEEDS=N adds NAME.s1 to NAME.sN with the listed seed plus 1000 * i, as
  # in the simulator flow
  sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/*/tests.list | grep -E -- "$filter" | awk -v b="$build" \
    -v skip="$(awk '!/^#/ && NF {print $1}' "$skipped" 2>/dev/null | tr '\n' ' ')" -v seeds="${SEEDS:-0}" -v names="$names" \
    'BEGIN {if (seeds !~ /^[0-9]+$/) {print "SEEDS must be a count of seeds" >"/dev/stderr"; exit 1}
            n = split(skip, s, " "); for (i = 1; i <= n; i++) left[s[i]]
            if (names == "") all = 1
            else while ((getline line <names) > 0) if (split(line, word, " ") == 2 && word[1] == b) keep[word[2]]}
     ($2 == "all" || $2 == b) && !($1 in left) && (all || $1 in keep) {$1 = $1; print; name = $1; seed = $5
       for (i = 1; i <= seeds; i++) {$1 = name ".s" i; $5 = seed + 1000 * i; print}}' >"$out/$build/tests"
  awk '{print $1}' "$out/$build/tests" | while read -r name; do
    rm -f "$out/$build/$name".{result,dat,log,time}
  done
done

COVERAGE_CLANG=$(command -v clang++ || ls /usr/bin/clang++-[0-9]* 2>/dev/null | sort -V | tail -n 1)
export COVERAGE_CLANG
echo "compilers: top-level models at -O0 by ${COVERAGE_CLANG:-g++ (no clang)}, the others by g++"

# Model of each testbench of each build, one line each: TOP FILELIST KEY
option_key=$( (printf '%s\n' "${options[@]}" | grep -vxF "$testbench_vlt"; cat "$testbench_vlt"; echo "$library_opt") \
  | sha1sum | cut -c1-16)
for build in full min; do
  awk '{print $4}' "$out/$build/tests" | sort -u | while read -r filelist; do
    source_key=$(verilator -E -f "$filelist" +incdir+rtl/common $(defines_of "$build") 2>&1 | sha1sum | cut -c1-16)
    awk -v f="$filelist" '$4 == f {print $3}' "$out/$build/tests" | sort -u | while read -r top; do
      opt=-O0
      [[ $top =~ $fabric_tops ]] && [ "$(awk -v t="$top" '$3 == t' "$out/$build/tests" | wc -l)" -ge "$optimized_tests" ] && opt=-O1
      echo "$top $filelist $(echo "$top $filelist $option_key $source_key $opt $(compiler_of "$opt" "$top")" | sha1sum | cut -c1-16) $build $opt"
    done
  done >"$out/$build/models"
done
export COVERAGE_RUNTIME=$out/models/runtime_$option_key

# Every model and test is a target of one makefile, so that the tests of a
# model start as soon as it is built and the jobs never exceed JOBS. The
# compilers of a model take their jobs from make (the + below). The
# top-level testbenches come first, because their models and tests take
# longest.
self=$root/dv/coverage.sh
{
  echo "all:"
  echo "runtime.gcc:"
  echo "	@MODEL_COMPILER=gcc $self --runtime"
  echo "runtime.clang:"
  echo "	@MODEL_COMPILER=clang $self --runtime"
  cat "$out"/full/models "$out"/min/models | awk '!seen[$3]++' | awk -v fabric="$fabric_tops" '{print ($1 ~ fabric ? 0 : 1), $0}' \
    | sort -s -k1,1n | cut -d' ' -f2- | while read -r top filelist key build opt; do
    groups=1
    [[ $top =~ $fabric_tops ]] && groups=8
    compiler=$(compiler_of "$opt" "$top")
    echo "model.$key: runtime.$compiler"
    echo "	+@MODEL_OPT=$opt MODEL_COMPILER=$compiler $self --model $key $top $filelist $groups $(defines_of "$build")"
  done
  for build in full min; do
    awk -v fabric="$fabric_tops" '{print ($3 ~ fabric ? 0 : 1), $0}' "$out/$build/tests" | sort -s -k1,1n | cut -d' ' -f2- \
      | while read -r line; do
        read -r name _ top filelist _ <<<"$line"
        key=$(awk -v t="$top" -v f="$filelist" '$1 == t && $2 == f {print $3}' "$out/$build/models")
        echo "all: test.$build.$name"
        echo "test.$build.$name: model.$key"
        echo "	@$self --test $build ${line//\$/\$\$}"
      done
  done
} >"$out/steps.mk"
rm -f "$out"/models/*.time
cpu_start=$(cpu_seconds)
make -k -j "$jobs" -f "$out/steps.mk" all >"$out/steps.log" 2>&1
grep -E "^(no model|Verilator's library)" "$out/steps.log"
steps_cpu=$(($(cpu_seconds) - cpu_start))
steps_wall=$((SECONDS - start))

# A test whose model was not built fails
for build in full min; do
  awk '{print $1}' "$out/$build/tests" | while read -r name; do
    [ -e "$out/$build/$name.result" ] || echo "FAIL $name" >"$out/$build/$name.result"
  done
done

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
merge_start=$SECONDS
cpu_start=$(cpu_seconds)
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

# Time of each step. The models and tests run side by side, so their
# processor times are summed from each one's own and the wall time is that
# of both.
echo "time: models and tests $steps_wall s wall, $steps_cpu s processor"
echo "time: models $(cat "$out"/models/*.time 2>/dev/null | awk '{cpu += $2 + $3; n++} END {printf "%d built, %.0f s processor", n, cpu}')"
echo "time: tests $(for build in full min; do awk -v d="$out/$build" '{print d "/" $1 ".time"}' "$out/$build/tests"; done | xargs cat 2>/dev/null | awk '{cpu += $2 + $3; n++} END {printf "%d run, %.0f s processor", n, cpu}')"
echo "time: merge $((SECONDS - merge_start)) s wall, $(($(cpu_seconds) - cpu_start)) s processor"

# Cover points, unless the caller reads them after the simulator's tests
points=0
if [ "${COVER_POINTS:-1}" = 1 ] && ! dv/cover_points.sh "$out"; then
  points=1
fi
echo "coverage: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ] && [ "$below" -eq 0 ] && [ "$points" -eq 0 ]
