#!/usr/bin/env bash
# Draw COUNT mutant rows per unit and append them to the table.
# usage: dv/mutants/draw.sh [--since REV] [--lines FILE] SEED COUNT UNIT[=TEST]...
#        dv/mutants/draw.sh [--since REV] [--lines FILE] --list UNIT...
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
cd "$root"

# Candidate lines of rtl/*/cz_UNIT.sv and cz_UNIT_*.sv with their class and
# operator: UNIT FILE LINE CLASS OPERATOR OLD NEW, and with --lines the test
# of the line. Packages are searched only for listed lines.
candidates() {
  local packages=(! -name '*_pkg.sv')
  [ -n "$listed" ] && packages=()
  find rtl \( -name "cz_$1.sv" -o -name "cz_$1_*.sv" \) "${packages[@]}" | sort | xargs -r gawk -v unit="$1" -v fresh="$fresh" -v listed="$listed" '
  BEGIN {
    if (fresh != "") while ((getline place < fresh) > 0) changed[place]
    if (listed != "") while ((getline place < listed) > 0) { split(place, field, "\t"); picked[field[1]] = field[2] }
  }
  function put(name, pattern, to) {
    if (op != "" || !match(t, pattern)) return
    op = name
    new = substr(t, 1, RSTART - 1) (to == "" ? substr(t, RSTART + 1, RLENGTH - 1) : to) substr(t, RSTART + RLENGTH)
  }
  /^`(ifdef|else)/ { dropped = 1; next }
  /^`endif/ { dropped = 0; next }
  { t = $0; sub(/\/\/.*/, "", t); gsub(/^[ \t]+|[ \t]+$/, "", t) }
  t ~ /^\/\*/ { comment = 1 }
  comment { if (t ~ /\*\//) comment = 0; next }
  t ~ /^(property|sequence)\>/ { block = 1 }
  block { if (t ~ /^end(property|sequence)\>/) block = 0; next }
  t ~ /\<(assert|assume|cover)\>/ { check = 1 }
  check { if (t ~ /;$/) check = 0; next }
  dropped || t == "" || t ~ /\$/ || t ~ /^[.)#]/ || t ~ /^\w+ *:$/ || t ~ /^\w+(::\w+)?_t\>( *\[[^]]*\])* +\w/ { next }
  t ~ /^(module|import|input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|function|task|for|case|unique|enum|struct)\>/ { next }
  {
    op = ""
    put("eq-to-ne", " == ", " != "); put("ne-to-eq", " != ", " == ")
    put("gt-to-lt", " > ", " < "); put("lt-to-gt", " < ", " > ")
    put("and-to-or", " && ", " || "); put("or-to-and", " \\|\\| ", " && ")
    put("one-to-zero", "1'"'"'b1", "1'"'"'b0"); put("zero-to-one", "1'"'"'b0", "1'"'"'b1")
    put("plus-to-minus", " \\+ ", " - "); put("drop-not", "![^=]", "")
    if (op == "" && match(t, /^[A-Za-z_][A-Za-z_0-9.]*(\[[^]]*\])* *<= .*;$/)) {
      lhs = t; sub(/ *<= .*/, "", lhs); new = lhs " <= " lhs ";"
      if (new != t) op = "stuck-register"
    }
    if (op == "" || (fresh != "" && !((FILENAME ":" FNR) in changed))) next
    if (listed != "" && !((FILENAME ":" FNR) in picked)) next
    lhs = t; sub(/^assign +/, "", lhs); sub(/ *<?= .*/, "", lhs); gsub(/\[[^]]*\]/, "", lhs)
    control = t ~ /^(end )?(else )?if\>/ || t ~ / \? / || lhs ~ /(^|[_.])(valid|ready|state|en|enable|count|ptr|credit|grant|busy|full|empty|pend|pending|head|tail|last|alloc|free|stall|hold|take|sel|done|ack|lock|req|fire|push|pop|issue|wait|idle|start|mask|inject|irq|write|read|beat|sent)([_.[]|$)/
    printf "%s\t%s\t%d\t%s\t%s\t%s\t%s", unit, FILENAME, FNR, control ? "control" : "data", op, t, new
    if (listed != "") printf "\t%s", picked[FILENAME ":" FNR]
    printf "\n"
  }'
}

# A test that a row may name: listed for the full build
full_test() {
  sed -e 's/#.*//' dv/*/tests.list | gawk -v t="$1" '$1 == t && ($2 == "all" || $2 == "full") {f = 1} END {exit !f}'
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# With --since, only lines that the checkout adds or changes against REV are
# candidates. The list holds FILE:LINE of every added line of git diff -U0.
# With --lines, only the lines of FILE are, each given as FILE:LINE TEST.
fresh=""
since=""
listed=""
lines_file=""
while [ $# -gt 0 ]; do
  case $1 in
    --since)
      since=${2:?draw: --since needs a revision}
      shift 2
      git rev-parse -q --verify "$since^{commit}" >/dev/null || { echo "draw: $since is not a commit" >&2; exit 1; }
      fresh=$work/changed
      git diff -U0 "$since" -- rtl | gawk '
        /^\+\+\+ / { file = substr($2, 3); next }
        /^@@ / { split($3, range, ","); line = substr(range[1], 2); next }
        /^\+/ { print file ":" line++ }' >"$fresh"
      ;;
    --lines)
      lines_file=${2:?draw: --lines needs a file}
      shift 2
      [ -r "$lines_file" ] || { echo "draw: no line list at $lines_file" >&2; exit 1; }
      listed=$work/listed
      sed -e 's/#.*//' "$lines_file" | gawk 'NF {
          if (NF != 2 || $1 !~ /^rtl\/.*\.sv:[0-9]+$/) { print "draw: bad line in the list: " $0 > "/dev/stderr"; bad = 1 }
          print $1 "\t" $2 }
        END { exit bad }' >"$listed" || exit 1
      while IFS=$'\t' read -r place test; do
        full_test "$test" || { echo "draw: $place names $test, which is not a test of the full build" >&2; exit 1; }
      done <"$listed"
      ;;
    *) break ;;
  esac
done

[ "${1:-}" = --list ] && { shift; for unit; do candidates "$unit"; done; exit 0; }
[ $# -ge 3 ] || { echo "usage: $0 [--since REV] [--lines FILE] SEED COUNT UNIT[=TEST]... | [--since REV] [--lines FILE] --list UNIT..." >&2; exit 2; }
seed=$1 count=$2
shift 2
grep -q "^# draw $seed:" "$table" && { echo "draw: seed $seed was used already" >&2; exit 1; }

# Test and quotas of each unit. An odd count gives its extra row to control
# and data in turn, so that the draw stays half control.
turn=0
units=()
for spec in "$@"; do
  unit=${spec%%=*} test=${spec#*=}
  [ "$test" = "$spec" ] && test=$(gawk -F'\t' -v u="$unit" '$2 == u {t = $9} END {print t}' "$table")
  full_test "$test" || { echo "draw: unit $unit needs a test of the full build (UNIT=TEST)" >&2; exit 1; }
  odd=$((count % 2 * (1 - turn)))
  turn=$(((turn + count % 2) % 2))
  printf '%s\t%s\t%s\t%s\n' "$unit" "$test" $((count / 2 + odd)) $((count - count / 2 - odd)) >>"$work/quotas"
  candidates "$unit" >>"$work/candidates"
  units+=("$unit")
done

# A listed line that no operator fits, or that lies outside the units, is a
# slip in the list
if [ -n "$listed" ]; then
  missing=$(gawk -F'\t' 'FILENAME == ARGV[1] { found[$2 ":" $3]; next } !($1 in found) { print $1 }' \
    "$work/candidates" "$listed")
  [ -z "$missing" ] || { echo "draw: listed lines that are no candidates of the units:" $missing >&2; exit 1; }
fi

# One shuffle over every unit, seeded through an AES stream, then take lines
# in that order while the quota of their unit and class is open. Lines that
# the table holds already are skipped.
shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null) \
  "$work/candidates" >"$work/shuffled"
gawk -F'\t' '
  FILENAME == ARGV[1] { if (/^M[0-9]/) { seen[$3 "\t" $7]; id = substr($1, 2) + 1 > id ? substr($1, 2) + 1 : id }; next }
  FILENAME == ARGV[2] { test[$1] = $2; quota[$1 "\tcontrol"] = $3; quota[$1 "\tdata"] = $4; next }
  ($2 "\t" $6) in seen || quota[$1 "\t" $4] <= 0 { next }
  { seen[$2 "\t" $6]; quota[$1 "\t" $4]--
    printf "M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tyes\t-\n", id++, $1, $2, $3, $4, $5, $6, $7, ($8 != "" ? $8 : test[$1]) }
  END { for (k in quota) if (quota[k] > 0) { print "draw: no line left for " k > "/dev/stderr"; bad = 1 }; exit bad }
' "$table" "$work/quotas" "$work/shuffled" >"$work/rows"
{
  echo "# draw $seed: $count rows each over ${units[*]}${since:+, lines added or changed since $(git rev-parse --short=12 "$since")}${lines_file:+, lines of $lines_file on the RTL of $(git rev-parse --short=12 HEAD)}"
  cat "$work/rows"
} >>"$table"
cat "$work/rows"
