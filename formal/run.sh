#!/usr/bin/env bash
# Run the default tasks of every proof job under formal/ and fail when any
# task fails or ends undecided.
#
# FORMAL_OUT   output folder (build/formal)
# FORMAL_JOBS  regex on "unit/job task", for example 'rtr_prop req_' or 'home'
# FORMAL_PROCS tasks run at once (3), each task runs one solver
# FORMAL_LONG  1 adds the jobs named *_long.sby, which take far longer
# FORMAL_TASK_LIMIT  seconds a task may run before it fails (2300)
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${FORMAL_OUT:-$root/build/formal}
case "$out" in /*) ;; *) out=$root/$out ;; esac
filter=${FORMAL_JOBS:-.}
procs=${FORMAL_PROCS:-3}
mkdir -p "$out"

# List the tasks
list=$out/tasks.list
: >"$list"
for job in formal/*/*.sby; do
  [ -e "$job" ] || continue
  case "$job" in *_long.sby) [ "${FORMAL_LONG:-0}" = 1 ] || continue ;; esac
  tasks=$(cd "$(dirname "$job")" && sby --dumpdefaults "$(basename "$job")") || {
    echo "FAIL $job (cannot read its tasks)"
    exit 1
  }
  [ -n "$tasks" ] || tasks=-
  for task in $tasks; do
    name="$(basename "$(dirname "$job")")/$(basename "$job" .sby) $task"
    grep -qE -- "$filter" <<<"$name" && echo "$job $task" >>"$list"
  done
done

# One task: sby in the job's folder, since job files name their sources
# relative to it. The task passes only on a PASS status.
run_task() {
  local job=$1 task=$2
  local unit name dir log start status result
  unit=$(basename "$(dirname "$job")")
  name=$(basename "$job" .sby)
  dir=$out/$unit
  mkdir -p "$dir"
  local args=("$name.sby")
  local label=$unit/$name
  # Each task gets a folder of its own: the proof tool keeps a status
  # database beside the prefix, and two tasks of one job started together
  # must not share it.
  local prefix=$dir/$name/$name
  local workdir=$prefix
  if [ "$task" != - ]; then
    args+=("$task")
    label="$label $task"
    prefix=$dir/${name}_$task/$name
    workdir=${prefix}_$task
  fi
  mkdir -p "$(dirname "$prefix")"
  log=$dir/$name.log
  [ "$task" != - ] && log=$dir/${name}_$task.log
  start=$(date +%s)
  (cd "$(dirname "$job")" && timeout "${FORMAL_TASK_LIMIT:-2300}" sby -f -j 1 --prefix "$prefix" "${args[@]}") >"$log" 2>&1
  status=$?
  result=$(cat "$workdir/status" 2>/dev/null | cut -d' ' -f1)
  [ "$status" -eq 124 ] && result="timed out"
  if [ "$status" -eq 0 ] && [ "$result" = PASS ]; then
    echo "PASS $label ($(($(date +%s) - start)) s)"
  else
    echo "FAIL $label (${result:-no status}, $(($(date +%s) - start)) s, log $log)"
    grep -E 'summary|DONE' "$log" | tail -n 10
  fi
}
export -f run_task
export out

start=$(date +%s)
results=$out/results.txt
xargs -P "$procs" -L 1 bash -c 'run_task "$0" "$1"' <"$list" | tee "$results"

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
missing=$(($(wc -l <"$list") - passed - failed))
failed=$((failed + missing))
echo "formal wall time: $(($(date +%s) - start)) s"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
