#!/usr/bin/env bash
# Compile and run one testbench with Poppy.
# usage: tools/sim.sh FILELIST TOP SEED BUILD_DIR [+plusarg ...]
set -euo pipefail
filelist=$1
top=$2
seed=$3
build_dir=$4
shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build_dir"
cd "$build_dir"
exec poppy sim -f "$root/$filelist" +incdir+"$root/rtl/common" --top "$top" --seed "$seed" "$@"
