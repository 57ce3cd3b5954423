#!/usr/bin/env bash
# Run every proof job under formal/ (all its default tasks) and fail when any
# task fails or ends undecided. FORMAL_OUT sets the output folder and
# FORMAL_JOBS a regex on the job paths.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${FORMAL_OUT:-$root/build/formal}
case "$out" in /*) ;; *) out=$root/$out ;; esac
filter=${FORMAL_JOBS:-.}
passed=0
failed=0

for job in formal/*/*.sby; do
  [ -e "$job" ] || continue
  grep -qE -- "$filter" <<<"$job" || continue
  unit=$(basename "$(dirname "$job")")
  name=$(basename "$job" .sby)
  dir=$out/$unit
  mkdir -p "$dir"
  log=$dir/$name.log
  # Job files name their sources relative to their own folder
  (cd "$(dirname "$job")" && sby -f --prefix "$dir/$name" "$name.sby") >"$log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && ! grep -qE 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' "$log"; then
    passed=$((passed + 1))
    echo "PASS $unit/$name"
  else
    failed=$((failed + 1))
    echo "FAIL $unit/$name (log $log)"
    grep -E 'summary|DONE' "$log" | tail -n 10
  fi
done

echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
