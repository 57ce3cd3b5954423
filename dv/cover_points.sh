#!/usr/bin/env bash
# Cover points of the verification plan against the logs of both simulators.
# usage: dv/cover_points.sh [OUT_DIR]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${1:-$root/build/coverage}
mkdir -p "$out"
plan=doc/verification.rst
status=0

# Names from the first column of the table in the plan's "Cover points"
# section. Every word there must be a cover name, so that a pattern or a
# note in that column fails here instead of matching nothing.
awk '
  /^Cover points$/ {section = 1; next}
  section && /^Coverage$/ {exit}
  section && /^=+ +=+/ {rules++; if (rules == 1) width = index($0, " ") - 1; next}
  section && rules == 2 {print substr($0, 1, width)}
  section && rules == 3 {exit}
' "$plan" | tr ', ' '\n\n' | awk 'NF' >"$out/cover_plan.txt"
if [ ! -s "$out/cover_plan.txt" ]; then
  echo "FAIL no cover points read from the Cover points table of $plan"
  exit 1
fi
if grep -vqE '^[A-Za-z][A-Za-z0-9_]*$' "$out/cover_plan.txt"; then
  echo "FAIL words in the Cover points table that are not cover names:"
  grep -vE '^[A-Za-z][A-Za-z0-9_]*$' "$out/cover_plan.txt"
  status=1
fi

# Hits from every passed test: "COVER name count [name count ...]" lines.
# The simulator's logs come from make test of each build, Verilator's from
# the coverage runs. A test counts only with a PASS result of the last run,
# because the runners keep the logs of earlier runs and of tests that have
# left the lists, and a log can end in TEST PASSED while the run failed.
hits() {
  local tool=$1 dir result verdict name log
  shift
  for dir in "$@"; do
    for result in "$dir"/*.result; do
      [ -e "$result" ] || continue
      read -r verdict name <"$result"
      log=$dir/$name.log
      [ "$verdict" = PASS ] && [ -e "$log" ] && grep -q '^TEST PASSED' "$log" || continue
      awk -v tool="$tool" -v test="$name" '$1 == "COVER" {for (i = 2; i < NF; i += 2) print tool, $i, $(i + 1), test}' "$log"
    done
  done
}
{
  hits simulator build/full/test build/min/test
  hits verilator "$out/full" "$out/min"
} >"$out/cover_hits.txt"
for tool in simulator verilator; do
  if ! grep -q "^$tool " "$out/cover_hits.txt"; then
    echo "FAIL no passed test of the $tool reported a cover point (run make test and make coverage of both builds)"
    status=1
  fi
done

# One line per planned point: hits in each simulator and the first test
# that hit it
awk '
  FNR == NR {plan[$1] = 1; order[++n] = $1; next}
  $3 > 0 {count[$2, $1] += $3; if (!(($2) in first)) first[$2] = $4}
  {seen[$2] = 1}
  END {
    printf "%-44s %10s %10s  %s\n", "cover point", "simulator", "verilator", "first hit in"
    for (i = 1; i <= n; i++) {
      name = order[i]
      s = count[name, "simulator"] + 0
      v = count[name, "verilator"] + 0
      printf "%-44s %10d %10d  %s\n", name, s, v, (s + v) ? first[name] : "NOT HIT"
      if (s + v == 0) missed++
    }
    for (name in seen) if (!(name in plan)) extra = extra " " name
    if (extra != "") print "counted but not in the plan:" extra
    printf "cover points: %d in the plan, %d hit, %d not hit\n", n, n - missed, missed
    exit missed > 0
  }
' "$out/cover_plan.txt" "$out/cover_hits.txt" | tee "$out/cover_points.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
exit "$status"
