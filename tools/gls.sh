#!/usr/bin/env bash
# Netlist test: the synthesized 2 by 2 mesh under tb_top_gl in Poppy, from X.
# usage: tools/gls.sh NETLIST CELL_DIR OUT_DIR SEED [+plusarg ...]
set -uo pipefail
netlist=$1
cell_dir=$2
out=$3
seed=$4
shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "GLS FAIL: $*"
  exit 1
}

[ -f "$netlist" ] || fail "no netlist $netlist"
cells=("$cell_dir"/asap7sc7p5t_*_RVT_*.v)
[ -f "${cells[0]}" ] || fail "no cell models in $cell_dir"
mkdir -p "$out"

# The netlist's top is renamed so that dv/top/cz_fabric_gl.sv can stand in
# for cz_fabric under tb_top
sed -e 's/^module cz_fabric(/module cz_fabric_netlist(/' "$netlist" >"$out/cz_fabric_netlist.v"
grep -q '^module cz_fabric_netlist(' "$out/cz_fabric_netlist.v" || fail "$netlist has no module cz_fabric"

# Link valids and credits have no net of their own in the flat netlist. The
# flip-flops keep the register names of the RTL (with a suffix such as
# $_SDFF_PP0_), so the probe list takes the net on each one's output pin.
awk '
  /^  [A-Za-z0-9_]+ \\/ {
    name = ""
    if ($2 ~ /\.u_(req|rsp)_rtr\.g_output\[[0-9]+\]\.u_output\.link_valid_r\$/ ||
        $2 ~ /\.u_(req|rsp)_rtr\.g_input\[[0-9]+\]\.u_input\.credit_r\[[0-9]+\]\$/ ||
        $2 ~ /\.u_ni\.u_tx_(req|rsp)\.link_valid_r\$/ ||
        $2 ~ /\.u_ni\.u_rx_(req|rsp)\.credit_(valid|vc)_r\$/) {
      name = substr($2, 2)
      sub(/\$_[A-Z0-9_]+_$/, "", name)
    }
    next
  }
  name != "" && match($0, /\.QN?\([A-Za-z0-9_]+\)/) {
    net = substr($0, RSTART, RLENGTH)
    sub(/^\.QN?\(/, "", net)
    sub(/\)$/, "", net)
    printf "`CZ_GL_PROBE(\"%s\", %s)\n", name, net
    name = ""
  }
' "$out/cz_fabric_netlist.v" >"$out/cz_gl_probes.svh"
probes=$(wc -l <"$out/cz_gl_probes.svh")
[ "$probes" -gt 0 ] || fail "no link valid or credit flip-flop found in $netlist"

# A change of names in synthesis would shrink the list without emptying it,
# so every tile must give both networks' link valids and credits
tiles=$(grep -oE '^  [A-Za-z0-9_]+ \\g_row\[[0-9]+\]\.g_col\[[0-9]+\]\.u_tile\.' "$out/cz_fabric_netlist.v" \
  | awk '{print substr($2, 2)}' | sort -u)
[ -n "$tiles" ] || fail "no tile found in $netlist"
for tile in $tiles; do
  for net in req rsp; do
    found=$(grep -F "\"${tile}u_${net}_rtr." "$out/cz_gl_probes.svh")
    grep -qE 'u_output\.link_valid_r"' <<<"$found" || fail "no link valid of the $net router of $tile"
    grep -qE 'u_input\.credit_r\[' <<<"$found" || fail "no credit of the $net router of $tile"
  done
done
echo "netlist test: $probes link valid and credit flip-flops probed"

# Cell models without their specify blocks: a zero-delay netlist from X
log=$out/sim.log
poppy sim -f dv/top/tb_gl.f +incdir+rtl/common +incdir+"$out" "$out/cz_fabric_netlist.v" "${cells[@]}" \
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
