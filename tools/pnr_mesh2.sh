#!/usr/bin/env bash
# Layout of the 2 by 2 mesh by hierarchy: each kind of tile as a block, then
# the mesh top with the routed tiles as macros.
# usage: tools/pnr_mesh2.sh SYN_DIR PNR_DIR [STEP..]
# Steps, all of them in this order when none is given:
#   synth         gatesyn: each kind of tile and the fabric with cz_tile boxes
#   block KIND    laypnr: one kind of tile and its checks but eqcheck, then
#                 its abstract LEF and Liberty models (PNR_REUSE=1 keeps a
#                 finished layout, and its abstract when that is newer)
#   top           laypnr: the mesh top with the tile abstracts, all checks,
#                 and the report of the paths between tiles at each corner
#   check KIND    eqcheck on a laid-out kind, unit by unit where the
#                 kind keeps its units
#   tally         one line for each design, from the verdicts of the steps
# Settings come from tools/pnr.mk through the environment, as for
# pnr_run.sh, and MESH2_PARAMS, MESH2_KINDS (KIND:PARAM=VALUE[,..]),
# MESH2_UNITS and MESH2_KIND_UNITS (PARAM=VALUE:MODULE), and PNR_EQ_PARTS
# for the parts kept inside the units.
# Exit 0 pass, 1 fail.
set -uo pipefail
set -f
syn=$1
pnr=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "PNR FAIL mesh2: $*"
  exit 1
}

kinds=()
for spec in ${MESH2_KINDS:?MESH2_KINDS is not set}; do
  kinds+=("${spec%%:*}")
done
params=${MESH2_PARAMS:?MESH2_PARAMS is not set}
steps=("$@")
if [ "${#steps[@]}" -eq 0 ]; then
  rm -f "$pnr/mesh2_verdicts.txt"
  steps=(synth)
  for kind in "${kinds[@]}"; do
    steps+=(block "$kind")
  done
  steps+=(top)
  for kind in "${kinds[@]}"; do
    steps+=(check "$kind")
  done
  steps+=(tally)
fi

# The cell name of each kind in the fabric netlist, from the notes of
# synthesis that name each box by its parameters
box_of() {
  local kind=$1 spec fits pair name value note box match=""
  for spec in $MESH2_KINDS; do
    [ "${spec%%:*}" = "$kind" ] && break
  done
  while read -r note; do
    box=$(sed -E 's/^.* (cz_tile__[0-9a-f]+) stands for cz_tile.*$/\1/' <<<"$note")
    fits=1
    IFS=, read -r -a pairs <<<"${spec#*:}"
    for pair in "${pairs[@]}"; do
      name=${pair%%=*}
      value=${pair#*=}
      grep -qE "\\.$name\\((1'b)?$value\\)" <<<"$note" || fits=0
    done
    if [ "$fits" -eq 1 ]; then
      [ -z "$match" ] || fail "boxes $match and $box both fit the $kind tile"
      match=$box
    fi
  done < <(grep -E '\[SV-071\].* cz_tile__[0-9a-f]+ stands for cz_tile' "$syn/fabric/synth.log")
  [ -n "$match" ] || fail "no box of the fabric fits the $kind tile"
  echo "$match"
}

params_of() {
  local kind=$1 spec
  for spec in $MESH2_KINDS; do
    if [ "${spec%%:*}" = "$kind" ]; then
      echo "$params ${spec#*:}" | tr ',' ' '
      return
    fi
  done
  fail "unknown kind of tile $kind"
}

# Units kept apart in one kind of tile: MESH2_UNITS, and each module of
# MESH2_KIND_UNITS whose PARAM=VALUE the kind sets
units_of() {
  local kind=$1 spec units=${MESH2_UNITS:-}
  for spec in ${MESH2_KIND_UNITS:-}; do
    [[ " $(params_of "$kind") " == *" ${spec%%:*} "* ]] && units+=" ${spec#*:}"
  done
  echo "$units"
}

# Modules kept apart in one kind of tile: its units, and the parts of
# PNR_EQ_PARTS (UNIT:PART, PARENT/UNIT:PART) of every kept unit, down to
# the last level. A part goes in only where its unit, and its parent if
# named, are kept, because gatesyn refuses to keep a module that is not
# built.
kept_of() {
  local kept added spec unit
  kept=" $(units_of "$1") "
  added=1
  while [ "$added" -eq 1 ]; do
    added=0
    for spec in ${PNR_EQ_PARTS:-}; do
      unit=${spec%%:*}
      [[ "$kept" == *" ${spec#*:} "* ]] && continue
      [[ "$unit" != */* || "$kept" == *" ${unit%%/*} "* ]] || continue
      [[ "$kept" == *" ${unit#*/} "* ]] || continue
      kept+="${spec#*:} "
      added=1
    done
  done
  echo $kept
}

# Verdicts of the steps, one line each, for the tally
verdict() {
  mkdir -p "$pnr"
  sed -i "/^$1 /d" "$pnr/mesh2_verdicts.txt" 2>/dev/null
  echo "$1 $2" >>"$pnr/mesh2_verdicts.txt"
}

step_synth() {
  local kind status
  rm -rf "$syn"
  for kind in "${kinds[@]}"; do
    SYN_PARAMS=$(params_of "$kind") SYN_BOXES='' SYN_KEEP=$(kept_of "$kind") SYN_STAGES=1 \
      tools/syn_run.sh cz_tile syn/cz_tile.f "$syn/tile_$kind"
    status=$?
    [ -s "$syn/tile_$kind/netlist.v" ] || fail "synthesis of the $kind tile failed"
    [ "$status" -eq 0 ] || echo "synthesis of the $kind tile misses its figures; laying it out anyway"
  done
  SYN_PARAMS=$params SYN_BOXES=cz_tile SYN_KEEP='' SYN_STAGES=1 \
    tools/syn_run.sh cz_fabric rtl/cz_fabric.f "$syn/fabric"
  [ -s "$syn/fabric/netlist.v" ] || fail "synthesis of the mesh top failed"
}

# The block's netlist carries the cell name of its box, so that the routed
# tile and its abstract match the instances of the fabric netlist.
block_dir() {
  local kind=$1 box=$2 dir=$syn/block_$1
  if [ ! -s "$dir/netlist.v" ] || [ "$dir/netlist.v" -ot "$syn/tile_$kind/netlist.v" ]; then
    rm -rf "$dir"
    mkdir -p "$dir"
    sed -e "s/^module cz_tile(/module $box(/" "$syn/tile_$kind/netlist.v" >"$dir/netlist.v"
    grep -q "^module $box(" "$dir/netlist.v" || fail "the $kind netlist has no module cz_tile"
    cp -r "$syn/tile_$kind/stages" "$dir/stages"
  fi
  echo "$dir"
}

flow_vars() {
  echo DESIGN_CONFIG="$root/syn/mesh2/config.mk" OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$1" NUM_CORES="${PNR_THREADS:-4}"
}

step_block() {
  local kind=$1 box dir out status
  box=$(box_of "$kind") || fail "${box#PNR FAIL mesh2: }"
  dir=$(block_dir "$kind" "$box") || fail "${dir#PNR FAIL mesh2: }"
  out=$pnr/mesh2_$kind
  echo "laying out the $kind tile as $box"
  mkdir -p "$pnr"

  # Equivalence is left to the check step, so that it can run beside the
  # next layout. Every other item has passed when it is the only failure.
  MESH2_TILE=$box MESH2_KIND=$kind PNR_EQUIV=0 PNR_EQ_UNITS=$(units_of "$kind") \
    tools/pnr_run.sh mesh2 "$box" "$dir" "$out" 2>&1 | tee "$pnr/mesh2_$kind.txt"
  [ -d "$out/results" ] || fail "no layout of the $kind tile"
  if [ "$(tail -n 1 "$pnr/mesh2_$kind.txt")" = "PNR FAIL mesh2: equivalence not run" ]; then
    status=0
  else
    status=1
  fi

  # Abstract and timing models of the routed tile, one per corner. The do-
  # target runs on the routed layout as it stands; generate_abstract would
  # redo every stage of the flow first.
  local results
  results=$(find "$out/results" -mindepth 3 -maxdepth 3 -type d -name base | head -n 1)
  if [ "$results/$box.lef" -nt "$results/6_final.odb" ] && [ "$results/${box}_BC.lib" -nt "$results/6_final.odb" ]; then
    echo "abstract of the $kind tile kept, it is newer than the layout"
  else
    echo "abstract of the $kind tile (log $out/abstract.log)"
    (cd "$out" && MESH2_TILE=$box MESH2_KIND=$kind make -f "$FLOW_HOME/Makefile" \
      $(flow_vars "$root/$dir/netlist.v") do-generate_abstract) >"$out/abstract.log" 2>&1 ||
      fail "the abstract of the $kind tile was not written (log $out/abstract.log)"
  fi
  for file in "$box.lef" "${box}_WC.lib" "${box}_BC.lib" 6_final.gds; do
    [ -s "$results/$file" ] || fail "no $file for the $kind tile"
  done
  verdict "layout_$kind" "$([ "$status" -eq 0 ] && echo pass || echo fail)"
}

step_top() {
  local lefs="" wc="" bc="" gds="" kind box results out=$pnr/mesh2 status
  for kind in "${kinds[@]}"; do
    box=$(box_of "$kind") || fail "${box#PNR FAIL mesh2: }"
    results=$(find "$pnr/mesh2_$kind/results" -mindepth 3 -maxdepth 3 -type d -name base 2>/dev/null | head -n 1)
    [ -n "$results" ] && [ -s "$results/$box.lef" ] || fail "the $kind tile has no abstract (run its block step)"
    lefs+=" $root/$results/$box.lef"
    wc+=" $root/$results/${box}_WC.lib"
    bc+=" $root/$results/${box}_BC.lib"
    gds+=" $root/$results/6_final.gds"
  done
  echo "laying out the mesh top with the tiles as macros"
  MESH2_TILE='' MESH2_TILE_LEFS=$lefs MESH2_TILE_WC_LIBS=$wc MESH2_TILE_BC_LIBS=$bc MESH2_TILE_GDS=$gds \
    PNR_WC_LIBS="$PNR_WC_LIBS$wc" PNR_BC_LIBS="$PNR_BC_LIBS$bc" \
    PNR_PARAMS=$params PNR_FILELIST=rtl/cz_fabric.f PNR_REF_BOXES=cz_tile PNR_EQ_RESET='' PNR_EQ_UNITS='' \
    PNR_REPORT_SCRIPTS="$root/syn/mesh2/top_paths.tcl" \
    tools/pnr_run.sh mesh2 cz_fabric "$syn/fabric" "$out"
  status=$?
  verdict top "$([ "$status" -eq 0 ] && echo pass || echo fail)"
}

# The routed tile is proved unit by unit with pnr_equiv_units.sh, which
# wants the top under its RTL name, so a copy of the netlist takes it back.
step_check() {
  local kind=$1 box dir results status netlist
  box=$(box_of "$kind") || fail "${box#PNR FAIL mesh2: }"
  dir=$(block_dir "$kind" "$box") || fail "${dir#PNR FAIL mesh2: }"
  results=$(find "$pnr/mesh2_$kind/results" -mindepth 3 -maxdepth 3 -type d -name base 2>/dev/null | head -n 1)
  [ -n "$results" ] || fail "the $kind tile is not laid out (run its block step)"
  netlist=$pnr/mesh2_$kind/routed_cz_tile.v
  sed -E -e "s/^module $box ?\(/module cz_tile (/" "$results/6_final.v" >"$netlist"
  grep -qE '^module cz_tile ?\(' "$netlist" || fail "the routed $kind tile has no module $box"
  if [ -n "$(units_of "$kind")" ]; then
    PNR_TOP=cz_tile PNR_PARAMS=$(params_of "$kind") PNR_FILELIST=syn/cz_tile.f PNR_EQ_UNITS=$(units_of "$kind") \
      tools/pnr_equiv_units.sh "$netlist" "$dir/stages" "$pnr/mesh2_$kind/equiv"
  else
    PNR_TOP=cz_tile PNR_PARAMS=$(params_of "$kind") PNR_FILELIST=syn/cz_tile.f \
      tools/pnr_equiv.sh "$netlist" "$dir/stages" "$pnr/mesh2_$kind/equiv"
  fi
  status=$?
  verdict "equiv_$kind" "$([ "$status" -eq 0 ] && echo pass || echo fail)"
}

step_tally() {
  local failed=0 line
  [ -f "$pnr/mesh2_verdicts.txt" ] || fail "no step has run"
  for name in "${kinds[@]/#/layout_}" "${kinds[@]/#/equiv_}" top; do
    line=$(grep "^$name " "$pnr/mesh2_verdicts.txt")
    echo "mesh2 ${line:-$name not run}"
    [ "${line#* }" = pass ] || failed=1
  done
  [ "$failed" -eq 0 ] || fail "see the lines above"
  echo "PNR PASS mesh2"
}

while [ "${#steps[@]}" -gt 0 ]; do
  case ${steps[0]} in
    synth) step_synth; steps=("${steps[@]:1}") ;;
    block | check)
      [ "${#steps[@]}" -ge 2 ] || fail "${steps[0]} needs a kind of tile"
      "step_${steps[0]}" "${steps[1]}"
      steps=("${steps[@]:2}")
      ;;
    top) step_top; steps=("${steps[@]:1}") ;;
    tally) step_tally; steps=("${steps[@]:1}") ;;
    *) fail "unknown step ${steps[0]}" ;;
  esac
done
