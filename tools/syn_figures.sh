#!/usr/bin/env bash
# Figures of one gatesyn run, from the reports that tools/synth.tcl writes.
# usage: tools/syn_figures.sh TOP OUT_DIR [FLOP_BUDGET]
# Writes OUT_DIR/figures.txt. Exit 0 pass, 1 fail. A missing report, a line
# that does not parse or figures that disagree between reports are failures.
set -uo pipefail
set -f
top=$1
out=$2
budget=${3:-}
flop_cells=${SYN_FLOP_CELLS:-^(DFF|ASYNC_DFF|SDF)}
latch_cells=${SYN_LATCH_CELLS:-^(DHL|DLL)}
macro_cells=${SYN_MACRO_CELLS:-^(fakeram|fakeregfile)}

fail() {
  echo "SYN FAIL $top: $*" >&2
  exit 1
}

for report in synth.log results.rpt cells.rpt; do
  [ -s "$out/$report" ] || fail "report $out/$report is missing or empty"
done
[ -f "$out/boxes.txt" ] || fail "report $out/boxes.txt is missing"

# gatesyn only warns (SDC-002) on a constraint that it could not run, and the
# ports behind it then go untimed or keep another budget
sdc_failures=$(grep -E '\[SDC-002\]' "$out/synth.log")
[ -z "$sdc_failures" ] || fail "constraints not applied: $(head -n 1 <<<"$sdc_failures")"

# One figure from a file: the first line that matches, or a failure
pick() {
  local file=$1 pattern=$2 what=$3 value
  value=$(sed -n -E "s/$pattern/\\1/p" "$out/$file" | head -n 1)
  [ -n "$value" ] || fail "no $what in $out/$file"
  echo "$value"
}

number='-?[0-9]+(\.[0-9]+)?'

# Summary of the run
cells=$(pick results.rpt "^cells ([0-9]+)$" "cell count") || exit 1
registers=$(pick results.rpt "^registers ([0-9]+)$" "register count") || exit 1
area=$(pick results.rpt "^area ($number)$" "area") || exit 1
ideal_slack=$(pick results.rpt "^worst slack ($number|none)$" "worst slack") || exit 1

# Layout estimate, by which synthesis was steered
flow040=$(grep -E '\[FLOW-040\]' "$out/synth.log" | head -n 1)
[ -n "$flow040" ] || fail "no FLOW-040 summary in $out/synth.log"
pattern="^.*\\] ([0-9]+) cells, ([0-9]+) of them registers, area ($number); the clock of ($number) ps is (met with|missed by) ($number) ps.*$"
grep -qE "$pattern" <<<"$flow040" || fail "FLOW-040 line does not parse: $flow040"
estimate_cells=$(sed -E "s/$pattern/\\1/" <<<"$flow040")
estimate_registers=$(sed -E "s/$pattern/\\2/" <<<"$flow040")
period=$(sed -E "s/$pattern/\\5/" <<<"$flow040")
verdict=$(sed -E "s/$pattern/\\7/" <<<"$flow040")
margin=$(sed -E "s/$pattern/\\8/" <<<"$flow040")
if [ "$verdict" = "met with" ]; then
  slack=$margin
else
  slack=-$margin
fi

flow046=$(grep -E '\[FLOW-046\]' "$out/synth.log" | head -n 1)
[ -n "$flow046" ] || fail "no FLOW-046 latest path in $out/synth.log"
pattern='^.*the latest path runs from ([^ ]+) to ([^ ,;]+)[,;].*$'
grep -qE "$pattern" <<<"$flow046" || fail "FLOW-046 line does not parse: $flow046"
path_start=$(sed -E "s/$pattern/\\1/" <<<"$flow046")
path_end=$(sed -E "s/$pattern/\\2/" <<<"$flow046")

# Flip-flops, latches and black boxes by cell
section=$(grep -cE "^=== $top ===$" "$out/cells.rpt")
[ "$section" -ge 1 ] || fail "no section for $top in $out/cells.rpt"
cell_lines=$(grep -E '^ +[0-9]+ +[0-9.]+ +[A-Za-z_][A-Za-z0-9_]*$' "$out/cells.rpt")
[ -n "$cell_lines" ] || fail "no cell lines in $out/cells.rpt"
count_cells() {
  awk -v pattern="$1" '$3 ~ pattern { sum += $1 } END { print sum + 0 }' <<<"$cell_lines"
}
flops=$(count_cells "$flop_cells")
latches=$(count_cells "$latch_cells")
macros=$(awk -v pattern="$macro_cells" '$3 ~ pattern { printf "%s x%d ", $3, $1 }' <<<"$cell_lines")
macro_area=$(awk -v pattern="$macro_cells" '$3 ~ pattern { sum += $2 } END { printf "%.1f", sum }' <<<"$cell_lines")
boxes=""
while read -r box; do
  [ -n "$box" ] || continue
  boxes+="$box x$(count_cells "^$box(__[0-9a-f]+)?\$") "
done <"$out/boxes.txt"

# The reports must agree with each other
[ "$cells" = "$estimate_cells" ] || fail "cells: $cells in results.rpt, $estimate_cells in FLOW-040"
[ "$registers" = "$estimate_registers" ] ||
  fail "registers: $registers in results.rpt, $estimate_registers in FLOW-040"
[ $((flops + latches)) -eq "$registers" ] ||
  fail "registers: $registers in results.rpt, but cells.rpt has $flops flip-flops and $latches latches"

cat >"$out/figures.txt" <<EOF
top=$top
cells=$cells
area=$area
flops=$flops
latches=$latches
flop_budget=$budget
black_boxes=${boxes% }
macros=${macros% }
macro_area=$macro_area
period_ps=$period
slack_ps=$slack
path_start=$path_start
path_end=$path_end
ideal_slack_ps=$ideal_slack
EOF

echo "$top: $flops flip-flops${budget:+ (budget $budget)}, $latches latches, $cells cells, area $area um2${boxes:+, black boxes ${boxes% }}"
[ -z "$macros" ] || echo "$top: macros ${macros% }, $macro_area um2 of the area"
echo "$top: worst setup slack $slack ps at $period ps by the layout estimate, from $path_start to $path_end"
echo "$top: worst setup slack $ideal_slack ps with ideal clocks and unrepaired nets (paths.rpt)"

result=0
if [ -n "$budget" ] && [ "$flops" -gt "$budget" ]; then
  echo "$top: $flops flip-flops exceed the budget of $budget"
  result=1
fi
if [ "$latches" -ne 0 ]; then
  echo "$top: $latches latches inferred"
  result=1
fi
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "$top: the $period ps clock is missed"
  result=1
fi
if [ "$result" -eq 0 ]; then
  echo "SYN PASS $top"
else
  echo "SYN FAIL $top"
fi
exit "$result"
