#!/usr/bin/env bash
# Lint of one build: Verilator on each kind of tile and on the fabric, then
# slang on the whole fabric.
# usage: dv/lint.sh FILELIST OUT_DIR K
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
filelist=$1
out=$2
k=$3
# shellcheck disable=SC2206
options=(${LINT_OPTIONS:--Wall})
mkdir -p "$out"
status=0

# One Verilator lint; its verdict goes to NAME.result
lint() {
  local name=$1 start=$SECONDS
  shift
  if verilator --lint-only "${options[@]}" "$@" rtl/lint.vlt >"$out/$name.log" 2>&1; then
    echo "PASS verilator $name ($((SECONDS - start)) s)" >"$out/$name.result"
  else
    echo "FAIL verilator $name (log $out/$name.log)" >"$out/$name.result"
  fi
}

# Each kind of tile is one netlist whose node number is an input, so these
# four tops lint every module below the fabric with the shipped parameters
rm -f "$out"/*.result
lint tile_plain --top-module cz_tile -GK="$k" -GIS_BRIDGE=0 -GIS_IO=0 -f "$filelist" &
lint tile_bridge --top-module cz_tile -GK="$k" -GIS_BRIDGE=1 -GIS_IO=0 -f "$filelist" &
lint tile_io --top-module cz_tile -GK="$k" -GIS_BRIDGE=0 -GIS_IO=1 -f "$filelist" &
lint tile_sock --top-module cz_tile -GK="$k" -GIS_BRIDGE=0 -GIS_IO=0 -GIS_SOCK=1 -f "$filelist" &

# The fabric around a tile with the same ports and no logic. Linting the
# whole mesh again would only repeat the tiles above and takes 6 GB.
mkdir -p "$out/stub"
stub=$out/stub/cz_tile.sv
{
  awk '/^module cz_tile / {copy = 1} copy {print} copy && /^\);/ {exit}' rtl/top/cz_tile.sv
  awk '/^module cz_tile / {copy = 1} copy && /^ *output / {
         match($0, /o_[A-Za-z0-9_]+ *(\[)?/)
         port = substr($0, RSTART, RLENGTH)
         unpacked = port ~ /\[$/
         sub(/ *\[?$/, "", port)
         printf "  assign %s = %s;\n", port, unpacked ? "'"'"'{default: '"'"'0}" : "'"'"'0"
       }
       copy && /^\);/ {exit}' rtl/top/cz_tile.sv
  echo 'endmodule'
} >"$stub"
if ! grep -q '^  assign o_' "$stub"; then
  echo "FAIL no outputs found for the stub tile in rtl/top/cz_tile.sv"
  status=1
fi

# The build's file list with the stub in place of the tile
flatten() {
  local line
  sed -e 's://.*::' -e '/^[[:space:]]*$/d' "$1" | while read -r line; do
    case "$line" in
      -f\ *) flatten "${line#-f }" ;;
      rtl/top/cz_tile.sv) echo "$stub" ;;
      *) echo "$line" ;;
    esac
  done
}
flatten "$filelist" >"$out/fabric.f"
if grep -qx "$stub" "$out/fabric.f"; then
  lint fabric --top-module cz_fabric -GK="$k" -f "$out/fabric.f" dv/lint_fabric.vlt &
else
  echo "FAIL rtl/top/cz_tile.sv is not in $filelist"
  status=1
fi

wait
for name in tile_plain tile_bridge tile_io tile_sock fabric; do
  if [ ! -e "$out/$name.result" ]; then
    echo "FAIL verilator $name: no result"
    status=1
  elif cat "$out/$name.result" && grep -q '^FAIL' "$out/$name.result"; then
    grep -E '^%(Warning|Error)' "$out/$name.log" | head -n 20
    status=1
  fi
done

start=$SECONDS
if slang --top cz_fabric -GK="$k" -f "$filelist" >"$out/slang.log" 2>&1; then
  echo "PASS slang fabric ($((SECONDS - start)) s)"
else
  echo "FAIL slang fabric (log $out/slang.log)"
  tail -n 20 "$out/slang.log"
  status=1
fi
exit "$status"
