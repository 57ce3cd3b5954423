#!/usr/bin/env bash
# Layout of one synthesized top with laypnr under the stock OpenROAD flow,
# then sign-off timing, the report check and equivalence checking.
# usage: tools/pnr_run.sh NAME TOP SYN_DIR OUT_DIR
# NAME selects syn/NAME/config.mk. SYN_DIR holds the netlist and the stages
# of tools/syn_run.sh. Settings come from tools/pnr.mk through the
# environment: PNR_THREADS, PNR_WC_LIBS, PNR_BC_LIBS, PNR_SDC, and for the
# equivalence check PNR_FILELIST, PNR_PARAMS, PNR_REF_LIBS and PNR_EQ_WALL.
# PNR_REUSE=1 keeps a finished layout in OUT_DIR and redoes the checks only.
# PNR_EQUIV=0 leaves out eqcheck, and the run then fails on equivalence not run.
# PNR_EQ_UNITS names the modules that synthesis kept apart: layout keeps
# their ports (pnr_modules.tcl), and each is proved alone with
# pnr_equiv_units.sh.
# PNR_REPORT_SCRIPTS names Tcl scripts that sign-off timing runs at each
# corner after its checks (REPORT_SCRIPTS of syn/corners.tcl).
# Exit 0 pass, 1 fail.
set -uo pipefail
set -f
name=$1
top=$2
syn_dir=$3
out=$4
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "PNR FAIL $name: $*"
  exit 1
}

config=$root/syn/$name/config.mk
netlist=$root/$syn_dir/netlist.v
[ -f "$config" ] || fail "no layout settings $config"
[ -s "$netlist" ] || fail "no netlist $syn_dir/netlist.v (run synthesis first)"
command -v laypnr >/dev/null || fail "laypnr is not on PATH"
command -v sta >/dev/null || fail "sta is not on PATH"
command -v openroad >/dev/null || fail "openroad is not on PATH"
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the flow"

# Layout
# Every stage is redone, because the netlist may have changed since the
# last run.
start=$(date +%s)
if [ "${PNR_REUSE:-0}" != 1 ]; then
  rm -rf "$out"
  mkdir -p "$out"
  echo "laying out $top from $syn_dir/netlist.v (log $out/flow.log)"
  unit_hooks=()
  [ -n "${PNR_EQ_UNITS:-}" ] && unit_hooks+=(PRE_FLOORPLAN_TCL="$root/tools/pnr_modules.tcl")
  (cd "$out" && make -f "$FLOW_HOME/Makefile" "${unit_hooks[@]}" \
    DESIGN_CONFIG="$config" \
    OPENROAD_EXE="$(command -v laypnr)" \
    POST_FLOORPLAN_TCL="$root/tools/pnr_floorplan.tcl" \
    SYNTH_NETLIST_FILES="$netlist" \
    NUM_CORES="${PNR_THREADS:-4}") >"$out/flow.log" 2>&1
  status=$?
  echo "layout_seconds=$(($(date +%s) - start))" >"$out/run.txt"
  if [ "$status" -ne 0 ]; then
    tail -n 20 "$out/flow.log"
    fail "the layout flow exited with $status"
  fi
fi
checks_start=$(date +%s)
layout_dir=$(find "$out/results" -mindepth 3 -maxdepth 3 -type d -name base 2>/dev/null | head -n 1)
[ -n "$layout_dir" ] && [ -s "$layout_dir/6_final.v" ] || fail "no routed netlist in $out/results"

# Sign-off timing, one corner at a time
failed=()
for corner in WC BC; do
  libs_var=PNR_${corner}_LIBS
  CORNER=$corner LIBS="${!libs_var}" DESIGN=$top LAYOUT_DIR=$layout_dir \
    SDC=$root/${PNR_SDC:-syn/cz.sdc} REPORT_DIR=$out REPORT_SCRIPTS="${PNR_REPORT_SCRIPTS:-}" \
    sta -no_splash -exit syn/corners.tcl >"$out/corner_$corner.log" 2>&1
  status=$?
  grep '^corner' "$out/corner_$corner.log"
  [ "$status" -eq 0 ] || failed+=("timing at $corner")
done

# Unrouted nets, counted in the final DEF by OpenROAD
lefs=$(cd "$out" && make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" \
  SYNTH_NETLIST_FILES="$netlist" print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS |
  sed -E 's/^[A-Z_]+: //' | tr '\n' ' ')
LEFS=$lefs DEF=$layout_dir/6_final.def openroad -no_init -exit syn/pnr_nets.tcl >"$out/nets.log" 2>&1 ||
  failed+=("the net count")

# Report check
syn/pnr_check.py "$out" || failed+=("the layout reports")

# Equivalence of the routed netlist with the RTL
if [ "${PNR_EQUIV:-1}" = 0 ]; then
  echo "EQUIV NOT RUN $top: left out by PNR_EQUIV=0"
  failed+=("equivalence not run")
elif [ -n "${PNR_EQ_UNITS:-}" ]; then
  PNR_TOP=$top tools/pnr_equiv_units.sh "$layout_dir/6_final.v" "$syn_dir/stages" "$out/equiv" ||
    failed+=("equivalence")
else
  PNR_TOP=$top tools/pnr_equiv.sh "$layout_dir/6_final.v" "$syn_dir/stages" "$out/equiv" ||
    failed+=("equivalence")
fi

echo "checks_seconds=$(($(date +%s) - checks_start))" >>"$out/run.txt"
if [ "${#failed[@]}" -gt 0 ]; then
  fail "${failed[*]}"
fi
echo "PNR PASS $name"
