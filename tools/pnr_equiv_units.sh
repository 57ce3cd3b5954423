#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL unit by unit, by eqcheck
# usage: tools/pnr_equiv_units.sh NETLIST STAGES_DIR OUT_DIR
# Settings from the environment as for pnr_equiv.sh, PNR_EQ_UNITS (the
# modules kept apart), PNR_EQ_UNIT_WALL (seconds for each check),
# PNR_EQ_UNIT_WALLS (MODULE:SECONDS for a unit that needs longer),
# PNR_EQ_PARTS (UNIT:PART or PARENT/UNIT:PART for a kept module inside a
# unit, which is then split once more and proved part by part, to any depth,
# with PNR_EQ_NET_UNIT naming the unit's module in the netlist), and the
# SYN_* settings of tools/synth.mk for the synthesis of each unit alone.
set -uo pipefail
set -f
netlist=$1
stages=$2
out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
top=${PNR_TOP:?PNR_TOP is not set}

fail() {
  echo "EQUIV FAIL $top: $*"
  exit 1
}

[ -s "$netlist" ] || fail "no netlist $netlist"
[ -f "${PNR_FILELIST:-}" ] || fail "no file list ${PNR_FILELIST:-}"
[ -d "$stages" ] || fail "no synthesis stages in $stages (synthesize with SYN_STAGES=1)"
stages=$(cd "$stages" && pwd -P)
[ -n "${PNR_EQ_UNITS:-}" ] || fail "PNR_EQ_UNITS names no unit"
command -v eqcheck >/dev/null || fail "eqcheck is not on PATH"
command -v gatesyn >/dev/null || fail "gatesyn is not on PATH"
[ -n "${SYN_LIBS:-}" ] || fail "SYN_LIBS is not set (the units are synthesized alone for their stages)"

rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd -P)

lib_args=()
lib_list=""
for lib in ${PNR_REF_LIBS:?PNR_REF_LIBS is not set}; do
  [ -f "$lib" ] || fail "library $lib not found"
  lib_args+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done
param_args=()
for param in ${PNR_PARAMS:-}; do
  param_args+=(-G "$param")
done
box_args=()
for unit in $PNR_EQ_UNITS; do
  box_args+=(--blackbox "$unit")
done

# Reference of the top with every unit as a box, and the inputs of each check
mkdir -p "$out/ref"
gatesyn ref --top "$top" "${lib_args[@]}" "${param_args[@]}" "${box_args[@]}" --boxes-by-parameters \
  --findings "$out/ref/findings.txt" -o "$out/ref/ref.v" -f "$PNR_FILELIST" >"$out/ref/ref.log" 2>&1 ||
  fail "the reference of the top was not written (log $out/ref/ref.log)"
[ -s "$out/ref/ref.v" ] && [ -f "$out/ref/ref.v.boxes" ] || fail "no reference in $out/ref"
tools/pnr_units.py "$netlist" "$top" "$out/ref" "$out" ${PNR_EQ_NET_UNIT:+"$PNR_EQ_NET_UNIT"} >"$out/units.log" 2>&1 || {
  cat "$out/units.log"
  fail "the netlist was not split into its units"
}
mkdir -p "$out/top/in"
cp "$out/ref/ref.v" "$out/ref/ref.v.boxes" "$out/ref/findings.txt" "$out/top/in/"

# check NAME TOP_GOLDEN TOP_NETLIST HINTS: one eqcheck job in $out/NAME,
# whose in/ holds ref.v, ref.v.boxes, findings.txt and net.v, guided by the
# synthesis stages in HINTS
check() {
  local name=$1 golden_top=$2 netlist_top=$3 hints=$4 wall=${5:-${PNR_EQ_UNIT_WALL:-1800}}
  local dir=$out/$name
  cp -rl "$hints" "$dir/in/stages" 2>/dev/null || cp -r "$hints" "$dir/in/stages"

  # An x of the reference may take any value where the findings name one
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$dir/in/findings.txt"; then
    golden_x=dont_care
  fi
  # A unit with outputs that layout left undriven is checked inside the
  # wrappers of pnr_units.py, which pass on every other output bit
  local boxes=in/ref.v.boxes
  [ -f "$dir/in/check_boxes.v" ] && boxes=in/check_boxes.v
  local golden_files="'in/ref.v', '$boxes'" netlist_files="'in/net.v', '$boxes'"
  if [ -f "$dir/in/check_ref.v" ]; then
    golden_files+=", 'in/check_ref.v'"
    netlist_files+=", 'in/check_net.v'"
    golden_top=cz_unit_check
    netlist_top=cz_unit_check
  fi
  # A part with no clock input is logic alone. Its job names no clock and
  # no reset, since eqcheck refuses a job that names a port the design lacks.
  # Only files that exist are read, and awk decides alone: under pipefail a
  # missing wrapper or a grep -q that stops early failed the search, and
  # the unit was then checked with no clock and no reset.
  local clock=${PNR_EQ_CLOCK:-i_clk} clocked=0 sources=("$dir/in/net.v")
  [ -f "$dir/in/check_net.v" ] && sources+=("$dir/in/check_net.v")
  awk -v top="$netlist_top" -v clock="$clock" '
    $1 == "module" { name = $2; sub(/\(.*/, "", name); inside = (name == top) }
    inside && $0 ~ ("^[ \t]*input[ \t]+(\\[[0-9]+:[0-9]+\\][ \t]*)?" clock "[ \t]*;") { found = 1; exit }
    END { exit !found }' "${sources[@]}" && clocked=1
  cat >"$dir/job.yaml" <<EOF
input_paths:
  - [$golden_files]
  - [$netlist_files]
verilog_design1_top: '$golden_top'
verilog_design2_top: '$netlist_top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
hints: ['in/stages']
budget_wall_s: $wall
threads: ${PNR_EQ_THREADS:-1}
budget_rss_gb: ${PNR_EQ_MEMORY:-8}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
  [ "$clocked" = 0 ] || echo "clock: ['$clock']" >>"$dir/job.yaml"
  if [ "$clocked" = 1 ] && [ -n "${PNR_EQ_RESET:-}" ]; then
    cat >>"$dir/job.yaml" <<EOF
reset: {$PNR_EQ_RESET: 0}
reset_cycles: ${PNR_EQ_RESET_CYCLES:-2}
EOF
  fi

  # The wall budget is eqcheck's own, the timeout a backstop past it
  local start status
  start=$(date +%s)
  (cd "$dir" && timeout $((wall + 300)) eqcheck --config job.yaml) >"$dir/eqcheck.out" 2>&1
  status=$?
  local seconds=$(($(date +%s) - start))
  rm -rf "$dir/in/stages"
  local verdict
  case $status in
    0) verdict=equal ;;
    1) verdict="not equal" ;;
    2) verdict="no answer" ;;
    124) verdict="timed out" ;;
    *) verdict="exit $status" ;;
  esac
  printf '%-32s %-12s %6d s  golden_x %s\n' "$name" "$verdict" "$seconds" "$golden_x" | tee -a "$out/summary.txt"
  [ "$status" -eq 0 ]
}

# Each unit against its RTL with the parameters that the top gives it
failed=()
while read -r -u 3 box module instance base parameters; do
  [ -n "$box" ] || continue

  # The top's own logic and wiring, with the units as boxes on both sides.
  # A box output that its routed unit leaves undriven is 0 on both sides,
  # and a net of the routed top that nothing drives is tied to 0 where only
  # unread unit inputs take it (check_boxes.v and tied.txt of pnr_units.py).
  if [ "$box" = @top ]; then
    echo "top: $(grep -c . "$out/top/tied.txt") nets with no driver reach only unread unit inputs and are tied to 0 in its check (top/tied.txt)" |
      tee -a "$out/summary.txt"
    while read -r port bits; do
      echo "top: output $port (bits $bits) has no driver in the routed netlist and is left out of its check" |
        tee -a "$out/summary.txt"
    done <"$out/top/dropped.txt"
    check top "$top" "${PNR_EQ_NET_UNIT:-$top}" "$stages" || failed+=("the top")
    continue
  fi
  unit_params=()
  for param in $parameters; do
    unit_params+=(-G "$param")
  done
  # UNIT:PART applies wherever UNIT is split, PARENT/UNIT:PART only where
  # UNIT is a unit of PARENT (the proxy home inside cz_sock_home)
  parts=""
  for spec in ${PNR_EQ_PARTS:-}; do
    case ${spec%%:*} in
      "$base" | "$top/$base") parts+="${parts:+ }${spec#*:}" ;;
    esac
  done
  unit_syn=$root/${PNR_EQ_UNIT_SYN:-build/syn/units}/$box

  # A unit with kept parts of its own is split again: its own logic with
  # the parts as boxes, then each part, against stages of the unit
  # synthesized alone with the same parts kept
  if [ -n "$parts" ]; then
    ladder=$unit_syn/stages/ladder.txt
    if [ ! -s "$ladder" ] || [ "$(cat "$unit_syn/keep.txt" 2>/dev/null)" != "$parts" ] ||
      [ -n "$(find $(grep -v '^#' "$PNR_FILELIST") -newer "$ladder" 2>/dev/null)" ]; then
      SYN_STAGES=1 SYN_KEEP="$parts" SYN_BOXES= SYN_PARAMS="$parameters" SYN_THREADS=${PNR_EQ_THREADS:-1} \
        tools/syn_run.sh "$base" "$PNR_FILELIST" "$unit_syn" >"$out/$box/syn.log" 2>&1
      echo "$parts" >"$unit_syn/keep.txt"
    fi
    if [ ! -s "$ladder" ]; then
      echo "$box: synthesis of $base alone gave no stages (log $out/$box/syn.log)" | tee -a "$out/summary.txt"
      failed+=("$instance")
      continue
    fi
    echo "$box: split into its own logic and the parts $parts"
    PNR_TOP=$base PNR_EQ_NET_UNIT=$module PNR_PARAMS=$parameters PNR_EQ_UNITS=$parts \
      PNR_EQ_UNIT_SYN=${PNR_EQ_UNIT_SYN:-build/syn/units}/$box.parts \
      tools/pnr_equiv_units.sh "$out/$box/in/net.v" "$unit_syn/stages" "$out/$box/parts"
    status=$?
    sed "s|^|$box/|" "$out/$box/parts/summary.txt" >>"$out/summary.txt" 2>/dev/null
    [ "$status" -eq 0 ] || failed+=("$instance")
    continue
  fi

  # Whole outputs that the routed unit leaves undriven leave the reference
  remove_args=()
  while read -r port bits; do
    [ "$bits" = all ] && remove_args+=(--remove-port "$port")
    echo "$box: output $port (bits $bits) has no driver in the routed unit and is left out of its check" |
      tee -a "$out/summary.txt"
  done <"$out/$box/dropped.txt"
  gatesyn ref --top "$base" "${lib_args[@]}" "${unit_params[@]}" "${remove_args[@]}" \
    --findings "$out/$box/in/findings.txt" -o "$out/$box/in/ref.v" -f "$PNR_FILELIST" \
    >"$out/$box/ref.log" 2>&1 || {
    echo "$box: the reference of $base was not written (log $out/$box/ref.log)" | tee -a "$out/summary.txt"
    failed+=("$instance")
    continue
  }
  if grep -q 'UTIL-014.*--remove-port' "$out/$box/ref.log"; then
    echo "$box: gatesyn did not remove a port (log $out/$box/ref.log)" | tee -a "$out/summary.txt"
    failed+=("$instance")
    continue
  fi
  [ -f "$out/$box/in/ref.v.boxes" ] || : >"$out/$box/in/ref.v.boxes"

  # The stages of the tile's synthesis describe the top alone, and eqcheck
  # leaves them out for a unit, so each unit is synthesized once more by
  # itself for stages whose ports are its own. They only guide the search,
  # and are made again only when a source is newer.
  ladder=$unit_syn/stages/ladder.txt
  if [ ! -s "$ladder" ] || [ -s "$unit_syn/keep.txt" ] ||
    [ -n "$(find $(grep -v '^#' "$PNR_FILELIST") -newer "$ladder" 2>/dev/null)" ]; then
    SYN_STAGES=1 SYN_KEEP= SYN_BOXES= SYN_PARAMS="$parameters" SYN_THREADS=${PNR_EQ_THREADS:-1} \
      tools/syn_run.sh "$base" "$PNR_FILELIST" "$unit_syn" >"$out/$box/syn.log" 2>&1
  fi
  if [ ! -s "$ladder" ]; then
    echo "$box: synthesis of $base alone gave no stages (log $out/$box/syn.log)" | tee -a "$out/summary.txt"
    failed+=("$instance")
    continue
  fi
  wall=${PNR_EQ_UNIT_WALL:-1800}
  for spec in ${PNR_EQ_UNIT_WALLS:-}; do
    [ "${spec%%:*}" = "$base" ] && wall=${spec#*:}
  done
  check "$box" "$base" "$module" "$unit_syn/stages" "$wall" || failed+=("$instance")
done 3< <(
  # Units with a longer budget go last, so that the others report first
  long=" "
  for spec in ${PNR_EQ_UNIT_WALLS:-}; do
    long+="${spec%%:*} "
  done
  while read -r line; do
    set -- $line
    [[ "$long" == *" $4 "* ]] || echo "$line"
  done <"$out/units.txt"
  echo @top
  while read -r line; do
    set -- $line
    [[ "$long" != *" $4 "* ]] || echo "$line"
  done <"$out/units.txt"
)

units=$(grep -c . "$out/units.txt")
if [ "${#failed[@]}" -gt 0 ]; then
  fail "${#failed[@]} of $((units + 1)) checks not proved: ${failed[*]} (summary $out/summary.txt)"
fi
echo "EQUIV PASS $top: $units units and the top proved equal to the RTL"
