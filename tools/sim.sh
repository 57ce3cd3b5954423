#!/usr/bin/env bash
# Compile and run one testbench with Poppy, from the repository root so that
# file lists name files from there.
# usage: tools/sim.sh FILELIST TOP SEED BUILD_DIR [+plusarg ...]
set -euo pipefail
filelist=$1
top=$2
seed=$3
build_dir=$4
shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$build_dir"

# +random_init starts every register of the fabric from a random two-state
# value instead of X, seeded by the test's seed
extra=()
for arg in "$@"; do
  if [ "$arg" = +random_init ]; then
    extra=(--two-state="random:$seed" --two-state-module cz_fabric)
  fi
done

# Tests of one testbench share its compiled image through a cache beside
# their build folders (SIM_CACHE overrides it). Poppy keys an image by the
# top, the defines and the options, rebuilds it when a source has changed
# and renames a new image into place, so tests that start together do not
# collide. Seeds, plusargs and the two-state start act at run time.
cache=${SIM_CACHE:-$(dirname "$build_dir")/sim_cache}
mkdir -p "$cache"

# SIM_THREADS caps Poppy's threads, both those that simulate (--threads)
# and those that build code while the test runs (--build-threads). Even
# from a warm cache every run links its code again, on five build threads
# by default. With one of each, ten tests took 47 and 63 s of processor
# time in two runs where the default took 102 and 103 s.
if [ -n "${SIM_THREADS:-}" ]; then
  extra+=(--threads "$SIM_THREADS" --build-threads "$SIM_THREADS")
fi

exec poppy sim -f "$filelist" +incdir+rtl/common --top "$top" --seed "$seed" --cache "$cache" "${extra[@]}" "$@"
