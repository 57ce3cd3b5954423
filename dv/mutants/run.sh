#!/usr/bin/env bash
# Run the active mutant rows, each on its own copy of the repository.
# usage: dv/mutants/run.sh [ID...]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
out=${MUTANT_OUT:-$root/build/mutants}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-180}
log_limit=${MUTANT_LOG_MB:-1024}
cd "$root"

rows() {
  awk -F'\t' '!/^#/ && $1 != "id" && NF' "$table"
}

# Table shape
if [ ! -r "$table" ]; then
  echo "mutants: no table at dv/mutants/mutants.tsv"
  exit 1
fi
bad_shape=$(rows | awk -F'\t' 'NF != 11 {print $1}')
duplicate=$(rows | cut -f1 | sort | uniq -d)
waivers=$(rows | awk -F'\t' '$11 != "-" && $11 !~ /^equivalent/' | wc -l)
if [ -n "$bad_shape" ] || [ -n "$duplicate" ]; then
  echo "mutants: malformed rows: $bad_shape $duplicate"
  exit 1
fi
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows are waived, at most two may be"
  exit 1
fi

if [ $# -gt 0 ]; then
  selected=$(printf '%s\n' "$@")
else
  selected=$(rows | awk -F'\t' '$10 == "yes" {print $1}')
fi
if [ -z "$selected" ]; then
  echo "mutants: no active row"
  exit 1
fi

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "${out:?}"/base "${out:?}"/M[0-9]*

# Copy of the repository as the tests see it
make_copy() {
  local dir=$1
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/Makefile" "$dir/"
  # the reachability test runs the proof harness
  [ -d "$root/formal" ] && cp -r "$root/formal" "$dir/"
  return 0
}

# FILELIST TOP of a test, from the copy's lists
test_entry() {
  local dir=$1 test=$2
  sed -e 's/#.*//' "$dir"/dv/*/tests.list | awk -v t="$test" '$1 == t && ($2 == "all" || $2 == "full") {print $4, $3; exit}'
}

# Elaborate the testbench around the changed RTL. The home testbench forces
# one bit of a RAM's read data, which the simulator accepts and slang does
# not, so that check is off.
build_check() {
  local dir=$1 filelist=$2 top=$3 log=$4
  (cd "$dir" && slang -q -Wno-bad-procedural-force -f "$filelist" +incdir+rtl/common --top "$top") >"$log" 2>&1
}

# Run one test in a copy; prints PASS, FAIL, TIMEOUT or LOGLIMIT. A test
# that keeps running while it logs an error every cycle can fill the disk in
# minutes, so the file size is capped and such a run is stopped.
run_test() {
  local dir=$1 test=$2 start elapsed verdict log size
  log=$dir/test/$test.log
  start=$(date +%s)
  (cd "$dir" && ulimit -f $((log_limit * 1024)) && BUILD=full SIM_DEFINES= TESTS="^$test[[:space:]]" \
    TEST_OUT="$dir/test" TEST_TIMEOUT="$limit" JOBS=1 dv/run_tests.sh) >"$dir/run.log" 2>&1
  elapsed=$(($(date +%s) - start))
  verdict=$(awk '{print $1}' "$dir/test/$test.result" 2>/dev/null)
  size=$(stat -c %s "$log" 2>/dev/null || echo 0)
  if [ "$verdict" = FAIL ] && [ "$size" -ge $((log_limit * 1024 * 1024)) ]; then
    verdict=LOGLIMIT
  elif [ "$verdict" = FAIL ] && [ "$elapsed" -ge "$limit" ]; then
    verdict=TIMEOUT
  fi
  # Keep the start and the end of a long log
  if [ "$size" -gt $((64 * 1024 * 1024)) ]; then
    { head -c 1M "$log" && echo "[log cut]" && tail -c 1M "$log"; } >"$log.cut" && mv "$log.cut" "$log"
  fi
  echo "${verdict:-NONE} $elapsed"
}
export -f make_copy test_entry build_check run_test
export root out limit log_limit table

# One mutant: copy, change one line, build, run
mutant_one() {
  local id=$1 dir=$out/$1 row unit file line old new test waiver filelist top result seconds status where copies moved
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "$id	no such row" >"$out/$id.verdict"
    return
  fi
  IFS=$'\t' read -r _ unit file line _ _ old new test _ waiver <<<"$row"
  # A proof takes minutes, so the mark is trusted unless PROVE=1
  if [[ $waiver == equivalent* ]]; then
    if [ "${PROVE:-0}" = 1 ]; then
      if "$root/dv/mutants/prove.sh" "$id" >"$out/$id.prove" 2>&1; then
        status="equivalent, proved"
      else
        status="equivalent, proof fails"
      fi
    else
      status="equivalent, proof not rerun"
    fi
    echo "$id	$status	$file:$line	$test" >"$out/$id.verdict"
    return
  fi
  make_copy "$dir"

  # Locate the old text at or nearest the recorded line
  read -r where copies <<<"$(OLD=$old awk -v want="$line" 'BEGIN {old = ENVIRON["OLD"]; best = 0; n = 0}
    {t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t)
     if (t == old) { n++; d = NR - want; if (d < 0) d = -d; if (best == 0 || d < bestd) { best = NR; bestd = d } } }
    END {print best, n}' "$dir/$file" 2>/dev/null)"
  if [ -z "$where" ] || [ "$where" -eq 0 ]; then
    echo "$id	line gone	$file:$line" >"$out/$id.verdict"
    return
  fi
  # The nearest of several equal lines may not be the one drawn, so the row
  # must name its line again before it runs
  if [ "$where" -ne "$line" ] && [ "$copies" -gt 1 ]; then
    echo "$id	line moved	$file:$line, text on $copies lines, nearest $where" >"$out/$id.verdict"
    return
  fi
  NEW=$new awk -v at="$where" 'BEGIN {new = ENVIRON["NEW"]}
    NR == at {match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) new; next}
    {print}' "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
  if cmp -s "$root/$file" "$dir/$file"; then
    echo "$id	not applied	$file:$where" >"$out/$id.verdict"
    return
  fi

  read -r filelist top <<<"$(test_entry "$dir" "$test")"
  if [ -z "$top" ]; then
    echo "$id	no test	$test" >"$out/$id.verdict"
    return
  fi
  if ! build_check "$dir" "$filelist" "$top" "$dir/build.log"; then
    echo "$id	does not build	$file:$where	$test" >"$out/$id.verdict"
    return
  fi
  read -r result seconds <<<"$(run_test "$dir" "$test")"
  case $result in
    FAIL) status=killed ;;
    PASS) status=survived ;;
    TIMEOUT) status="timed out" ;;
    LOGLIMIT) status="log limit" ;;
    *) status="no result" ;;
  esac
  moved=""
  [ "$where" -ne "$line" ] && moved="	(recorded at line $line)"
  echo "$id	$status	$file:$where	$test	${seconds}s$moved" >"$out/$id.verdict"
}
export -f mutant_one

# The chosen tests must build and pass on an unchanged copy
tests=$(for id in $selected; do awk -F'\t' -v id="$id" '$1 == id && $11 !~ /^equivalent/ {print $9}' "$table"; done | sort -u)
base=$out/base
make_copy "$base"
baseline_ok=1
for test in $tests; do
  read -r filelist top <<<"$(test_entry "$base" "$test")"
  if [ -z "$top" ]; then
    echo "mutants: test $test is not listed for the full build"
    baseline_ok=0
  elif ! build_check "$base" "$filelist" "$top" "$base/build_$test.log"; then
    echo "mutants: the build check fails on the unchanged copy for $test (log $base/build_$test.log)"
    baseline_ok=0
  fi
done
if [ "$baseline_ok" -eq 1 ] && [ -n "$tests" ]; then
  pattern="^($(paste -sd'|' <<<"$tests"))[[:space:]]"
  (cd "$base" && BUILD=full SIM_DEFINES= TESTS="$pattern" TEST_OUT="$base/test" \
    TEST_TIMEOUT="$limit" JOBS="$jobs" dv/run_tests.sh) >"$base/run.log" 2>&1
  for test in $tests; do
    if ! grep -qx "PASS $test" "$base/test/$test.result" 2>/dev/null; then
      echo "mutants: $test fails on the unchanged copy (log $base/test/$test.log)"
      baseline_ok=0
    fi
  done
fi
if [ "$baseline_ok" -ne 1 ]; then
  echo "mutants: 0 passed, $(wc -w <<<"$selected") failed"
  exit 1
fi

printf '%s\n' $selected | xargs -P "$jobs" -I{} bash -c 'mutant_one "$1"' _ {}

# Report. Survivors named in dv/known_issues.list are shown but not counted.
known=$(sed -e 's/#.*//' "$root/dv/known_issues.list" 2>/dev/null | awk 'NF {print $1}')
passed=0
failed=0
declare -A count
for id in $selected; do
  verdict=$(cat "$out/$id.verdict" 2>/dev/null || echo "$id	no result")
  status=$(cut -f2 <<<"$verdict")
  waiver=$(awk -F'\t' -v id="$id" '$1 == id {print $11}' "$table")
  if [ "$status" = survived ] && [ -n "$waiver" ] && [ "$waiver" != - ]; then
    status="survived, waived"
    verdict="$verdict	waived: $waiver"
  elif [ "$status" = survived ] && grep -qx "$id" <<<"$known"; then
    status="survived, known issue"
  fi
  count[$status]=$((${count[$status]:-0} + 1))
  case $status in
    killed | "survived, waived" | "equivalent, proved" | "equivalent, proof not rerun") passed=$((passed + 1)) ;;
    "survived, known issue") ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%s: %s\n' "$id" "$(cut -f2- <<<"$verdict" | sed "s/^[^\t]*/$status/" | tr '\t' ' ')"
done
summary=""
for status in killed "equivalent, proved" "equivalent, proof not rerun" "survived, waived" "survived, known issue" \
  survived "equivalent, proof fails" "does not build" "line gone" "line moved" "timed out" "log limit" "not applied" "no test" "no result" "no such row"; do
  [ -n "${count[$status]:-}" ] && summary="$summary${summary:+; }${count[$status]} $status"
done
echo "mutants: $summary"
echo "mutants: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
