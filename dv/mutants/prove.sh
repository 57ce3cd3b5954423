#!/usr/bin/env bash
# Prove a mutant row equivalent to the original RTL.
# usage: dv/mutants/prove.sh ID
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
out=${MUTANT_OUT:-$root/build/mutants}
id=$1
cd "$root"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "prove: no row $id"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ _ old new test _ _ <<<"$row"
module=$(awk '/^module[ \t]/ {sub(/^module[ \t]+/, ""); sub(/[ \t#(;].*/, ""); print; exit}' "$file")
filelist=$(sed -e 's/#.*//' dv/*/tests.list | awk -v t="$test" '$1 == t {print $4; exit}')
if [ -z "$module" ] || [ -z "$filelist" ]; then
  echo "prove: no module or file list for $id"
  exit 1
fi

dir=$out/prove_$id
rm -rf "$dir"
mkdir -p "$dir"

# The mutant under its own module name
where=$(OLD=$old awk -v want="$line" 'BEGIN {old = ENVIRON["OLD"]; best = 0}
  {t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t)
   if (t == old) { d = NR - want; if (d < 0) d = -d; if (best == 0 || d < bestd) { best = NR; bestd = d } } }
  END {print best}' "$file")
if [ "$where" -eq 0 ]; then
  echo "prove: $id line gone"
  exit 1
fi
NEW=$new awk -v at="$where" -v module="$module" 'BEGIN {new = ENVIRON["NEW"]}
  NR == at {match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) new; next}
  $1 == "module" && $2 == module {sub("module " module, "module " module "_mutant")}
  {print}' "$file" >"$dir/mutant.sv"

# RTL of the test's file list, packages first as listed. Every flop of both
# copies starts at zero and any input sequence is allowed from there, which
# includes a reset in the first cycle, so the proof covers every run after
# reset.
sources=$(grep -E '^rtl/' "$filelist" | grep -vx "$file" | tr '\n' ' ')
{
  echo "[options]"
  echo "mode prove"
  echo
  echo "[engines]"
  echo "abc pdr"
  echo
  echo "[script]"
  echo "read_slang $(for f in $sources $file; do printf '%s ' "$(basename "$f")"; done)mutant.sv --top ${module},${module}_mutant --ignore-assertions"
  echo "rename $module gold"
  echo "rename ${module}_mutant gate"
  echo "proc"
  echo "opt_clean"
  echo "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter"
  echo "hierarchy -top miter"
  echo "setundef -zero -init"
  echo "opt -fast"
  echo
  echo "[files]"
  for f in $sources $file; do echo "$root/$f"; done
  echo "$dir/mutant.sv"
} >"$dir/equiv.sby"

if (cd "$dir" && timeout "${PROVE_TIMEOUT:-1200}" sby -f equiv.sby) >"$dir/sby.log" 2>&1; then
  echo "prove: $id is equivalent ($file:$where)"
else
  echo "prove: $id not proved (log $dir/sby.log)"
  exit 1
fi
