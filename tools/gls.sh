#!/usr/bin/env bash
# Netlist test: the 2 by 2 mesh synthesized by hierarchy, under tb_top_gl in
# Poppy, from X.
# usage: tools/gls.sh SYN_DIR CELL_DIR OUT_DIR SEED [+plusarg ...]
# SYN_DIR is the synthesis folder of pnr_mesh2.sh (fabric/, tile_KIND/), and
# MESH2_KINDS and MESH2_PARAMS come from tools/pnr.mk.
set -uo pipefail
syn=$1
cell_dir=$2
out=${3:?no output folder}
seed=$4
shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "GLS FAIL: $*"
  exit 1
}

cells=("$cell_dir"/asap7sc7p5t_*_RVT_*.v)
[ -f "${cells[0]}" ] || fail "no cell models in $cell_dir"
rm -rf "$out"
mkdir -p "$out"

# Copies of the fabric and tile netlists under the names of the fabric's
# boxes, and the probe list of link valid and credit flip-flops
MESH2_KINDS=${MESH2_KINDS:-} MESH2_PARAMS=${MESH2_PARAMS:-} python3 tools/gls_netlist.py "$syn" "$out" || exit 1
mapfile -t netlists <"$out/netlists.f"
[ "${#netlists[@]}" -gt 1 ] || fail "no tile netlists were written"

# Cell models without their specify blocks: a zero-delay netlist from X
log=$out/sim.log
poppy sim -f dv/top/tb_gl.f +incdir+rtl/common +incdir+"$out" "${netlists[@]}" "${cells[@]}" \
  -nospecify --top tb_top_gl --seed "$seed" --threads "${GLS_THREADS:-2}" "$@" >"$log" 2>&1
status=$?
grep -E '^(TEST|X CHECK|ERROR|FATAL)' "$log" | head -n 20
if [ "$status" -ne 0 ]; then
  tail -n 5 "$log"
  fail "the simulator exited with $status (log $log)"
fi
grep -q '^TEST PASSED' "$log" || fail "no TEST PASSED in $log"
grep -q '^X CHECK PASSED' "$log" || fail "no X CHECK PASSED in $log"
echo "GLS PASS"
