#!/usr/bin/env bash
# Synthesis and timing of the full design, by hierarchy: gatesyn builds each
# kind of tile once and the fabric with the tiles as black boxes, laypnr
# writes a Liberty timing model of each kind and times the fabric netlist
# with the tiles as cells of those models. The figures of the whole design
# add up the tiles by kind and the fabric's own cells.
# usage: tools/syn_fabric.sh OUT_DIR
# Settings come from tools/synth.mk through the environment, as for
# syn_run.sh, and SYN_TILE_KINDS, a list of KIND:PARAM=VALUE[,PARAM=VALUE].
# Exit 0 pass, 1 fail, 3 not run.
set -uo pipefail
set -f
out=$1
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

fail() {
  echo "SYN FAIL cz_fabric: $*"
  exit 1
}

[ -n "${SYN_TILE_KINDS:-}" ] || fail "SYN_TILE_KINDS is not set"
command -v laypnr >/dev/null || fail "laypnr is not on PATH"
rm -rf "$out"
mkdir -p "$out"

# A pin-only LEF of a timing model, so that laypnr can link the fabric and
# buffer its nets. The outline is a square of the tile's area, and the pins
# sit on its edge in the order of the model; their places do not matter
# before placement.
model_lef() {
  local lib=$1 cell=$2 area=$3 lef=$4
  awk -v cell="$cell" -v area="$area" '
    /^ *pin\("/ { name = $0; sub(/^ *pin\("/, "", name); sub(/"\).*$/, "", name); next }
    /^ *direction *:/ && name != "" {
      dir = $3; sub(/;/, "", dir); pins[++n] = name; dirs[n] = toupper(dir); name = ""
    }
    END {
      side = sprintf("%.3f", sqrt(area))
      pitch = 4 * side / (n + 1)
      print "VERSION 5.8 ;"
      print "BUSBITCHARS \"[]\" ;"
      print "DIVIDERCHAR \"/\" ;"
      print "MACRO " cell
      print "  CLASS BLOCK ;"
      print "  ORIGIN 0 0 ;"
      print "  SIZE " side " BY " side " ;"
      for (i = 1; i <= n; i++) {
        at = i * pitch
        if (at < side) { x = at; y = 0 } else if (at < 2 * side) { x = side; y = at - side }
        else if (at < 3 * side) { x = 3 * side - at; y = side } else { x = 0; y = 4 * side - at }
        print "  PIN " pins[i]
        print "    DIRECTION " dirs[i] " ;"
        print "    USE " (pins[i] == "i_clk" ? "CLOCK" : "SIGNAL") " ;"
        print "    PORT"
        print "      LAYER M4 ;"
        printf "        RECT %.3f %.3f %.3f %.3f ;\n", x, y, x + 0.024, y + 0.024
        print "    END"
        print "  END " pins[i]
      }
      print "END " cell
      print "END LIBRARY"
    }' "$lib" >"$lef"
  grep -q "^  PIN " "$lef" || fail "no pins in the timing model $lib"
}

# Figure NAME of a figures.txt
figure() {
  local value
  value=$(sed -n -E "s/^$2=(.*)$/\\1/p" "$1")
  [ -n "$value" ] || fail "no $2 in $1"
  echo "$value"
}

# Each kind of tile, once. A kind that misses the clock still has its
# figures, so the run goes on and fails at the end.
missed=()
for spec in $SYN_TILE_KINDS; do
  kind=${spec%%:*}
  params=${spec#*:}
  SYN_PARAMS=${params//,/ } SYN_BOXES='' tools/syn_run.sh cz_tile syn/cz_tile.f "$out/tile_$kind"
  status=$?
  [ "$status" -eq 3 ] && exit 3
  if [ "$status" -ne 0 ]; then
    [ -s "$out/tile_$kind/figures.txt" ] || fail "tile kind $kind failed"
    missed+=("tile kind $kind")
  fi
done

# The fabric, with every tile a black box named by its parameters
SYN_PARAMS='' SYN_BOXES=cz_tile tools/syn_run.sh cz_fabric rtl/cz_fabric.f "$out/fabric"
status=$?
[ "$status" -eq 3 ] && exit 3
if [ "$status" -ne 0 ]; then
  [ -s "$out/fabric/figures.txt" ] || fail "the fabric with the tiles as black boxes failed"
  missed+=("the fabric's own logic")
fi

# Which box stands for which kind, from the notes that name each box
box_notes=$(grep -E '\[SV-071\].* cz_tile__[0-9a-f]+ stands for cz_tile' "$out/fabric/synth.log")
[ -n "$box_notes" ] || fail "no tile boxes named in $out/fabric/synth.log"
models=()
model_lefs=()
summary=()
total_flops=$(figure "$out/fabric/figures.txt" flops)
total_cells=$(figure "$out/fabric/figures.txt" cells)
total_area=$(figure "$out/fabric/figures.txt" area)
worst=$(figure "$out/fabric/figures.txt" slack_ps)
worst_where="the fabric's own logic"
tiles=0
while read -r note; do
  box=$(sed -E 's/^.* (cz_tile__[0-9a-f]+) stands for cz_tile.*$/\1/' <<<"$note")
  text=$(sed -E 's/^.* stands for (cz_tile.*)$/\1/' <<<"$note")
  match=""
  for spec in $SYN_TILE_KINDS; do
    kind=${spec%%:*}
    fits=1
    IFS=, read -r -a pairs <<<"${spec#*:}"
    for pair in "${pairs[@]}"; do
      name=${pair%%=*}
      value=${pair#*=}
      grep -qE "\\.$name\\((1'b)?$value\\)" <<<"$text" || fits=0
    done
    if [ "$fits" -eq 1 ]; then
      [ -z "$match" ] || fail "$box fits both kinds $match and $kind: $text"
      match=$kind
    fi
  done
  [ -n "$match" ] || fail "$box is no kind of SYN_TILE_KINDS: $text"
  count=$(grep -cE "^ *$box " "$out/fabric/netlist.v")
  [ "$count" -gt 0 ] || fail "no instance of $box in the fabric netlist"
  tiles=$((tiles + count))

  # Timing model of the kind, under the box's name
  figures=$out/tile_$match/figures.txt
  echo "timing model of the $match tile as $box ($count in the fabric)"
  SYN_LIBS=$SYN_LIBS SYN_SDC=$SYN_SDC MODEL_NETLIST=$out/tile_$match/netlist.v MODEL_TOP=cz_tile \
    MODEL_CELL=$box MODEL_OUT=$out/$box.lib \
    laypnr -exit tools/syn_model.tcl >"$out/model_$match.log" 2>&1 ||
    fail "timing model of the $match tile failed (log $out/model_$match.log)"
  [ -s "$out/$box.lib" ] || fail "no timing model $out/$box.lib"
  models+=("$out/$box.lib")
  model_lef "$out/$box.lib" "$box" "$(figure "$figures" area)" "$out/$box.lef"
  model_lefs+=("$out/$box.lef")

  flops=$(figure "$figures" flops)
  cells=$(figure "$figures" cells)
  area=$(figure "$figures" area)
  slack=$(figure "$figures" slack_ps)
  macros=$(sed -n -E 's/^macros=(.*)$/\1/p' "$figures")
  total_flops=$((total_flops + count * flops))
  total_cells=$((total_cells + count * cells))
  total_area=$(awk -v a="$total_area" -v n="$count" -v b="$area" 'BEGIN { printf "%.1f", a + n * b }')
  if awk -v s="$slack" -v w="$worst" 'BEGIN { exit !(s < w) }'; then
    worst=$slack
    worst_where="inside the $match tile"
  fi
  summary+=("tile $match x$count: $flops flip-flops, $cells cells, area $area um2 each, macros ${macros:-none}, slack $slack ps")
done <<<"$box_notes"

# The whole netlist, with the tiles as cells
SYN_LIBS=$SYN_LIBS SYN_SDC=$SYN_SDC SYN_DONT_USE=${SYN_DONT_USE:-} TOP_NETLIST=$out/fabric/netlist.v TOP_MODELS="${models[*]}" \
  TOP_LEFS="$SYN_LEFS ${model_lefs[*]}" TOP_OUT=$out/top_slack.txt laypnr -exit tools/syn_top.tcl >"$out/top.log" 2>&1 ||
  fail "timing of the fabric with the tile models failed (log $out/top.log)"
[ -s "$out/top_slack.txt" ] || fail "no $out/top_slack.txt"
timed_tiles=$(sed -n -E 's/^tiles ([0-9]+)$/\1/p' "$out/top_slack.txt")
[ "$timed_tiles" = "$tiles" ] || fail "the timing saw ${timed_tiles:-no} tiles, the netlist has $tiles"
for group in all tile_to_tile csr_to_tile tile_to_csr tile_to_port; do
  value=$(sed -n -E "s/^slack $group (-?[0-9.]+)$/\\1/p" "$out/top_slack.txt")
  [ -n "$value" ] || fail "no timed path in group $group ($out/top_slack.txt)"
  declare "slack_$group=$value"
done
if awk -v s="$slack_all" -v w="$worst" 'BEGIN { exit !(s < w) }'; then
  worst=$slack_all
  worst_where="between the tiles and the fabric's logic"
fi

cat >"$out/figures.txt" <<EOF
top=cz_fabric
tiles=$tiles
flops=$total_flops
cells=$total_cells
area=$total_area
slack_ps=$worst
slack_where=$worst_where
slack_top_ps=$slack_all
slack_tile_to_tile_ps=$slack_tile_to_tile
slack_csr_to_tile_ps=$slack_csr_to_tile
slack_tile_to_csr_ps=$slack_tile_to_csr
slack_tile_to_port_ps=$slack_tile_to_port
EOF

for line in "${summary[@]}"; do
  echo "cz_fabric: $line"
done
echo "cz_fabric: $tiles tiles, $total_flops flip-flops, $total_cells cells, area $total_area um2 in all"
echo "cz_fabric: slack at the top $slack_all ps (tile to tile $slack_tile_to_tile ps, register block to tile $slack_csr_to_tile ps, tile to register block $slack_tile_to_csr ps, tile to output port $slack_tile_to_port ps)"
echo "cz_fabric: worst setup slack $worst ps, $worst_where"
if [ "${#missed[@]}" -gt 0 ] || awk -v s="$worst" 'BEGIN { exit !(s < 0) }'; then
  echo "SYN FAIL cz_fabric: the clock is missed${missed:+ (${missed[*]})}"
  exit 1
fi
echo "SYN PASS cz_fabric"
