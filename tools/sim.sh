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
# collide. Seeds and plusargs act at run time. A run with the two-state
# start leaves no image in the cache, so it is compiled each time.
cache=${SIM_CACHE:-$(dirname "$build_dir")/sim_cache}
mkdir -p "$cache"

# SIM_THREADS caps Poppy's threads (--threads). For all but the whole 7 by
# 7 and 8 by 8 fabrics it also caps the threads that build code while the
# test runs (--build-threads), five by default, because even from a warm
# cache every run links its code again. With one of each, ten smaller tests
# took 47 and 63 s of processor time in two runs where the default took 102
# and 103 s, two 3 by 3 top-level tests 67 s instead of 107 s over two
# runs, and mesh8_reset 18 s instead of 25 s. The large fabrics link
# far more code before they run at speed: top_smoke_k8 took 57 and 87 s
# with one build thread, 46 s with two and 24 and 28 s with the default.
if [ -n "${SIM_THREADS:-}" ]; then
  extra+=(--threads "$SIM_THREADS")
  if ! [[ $top =~ ^tb_(top|sock)_k[78] ]]; then
    extra+=(--build-threads "$SIM_THREADS")
  fi
fi

exec poppy sim -f "$filelist" +incdir+rtl/common --top "$top" --seed "$seed" --cache "$cache" "${extra[@]}" "$@"
