#!/bin/sh
# Check the protocol models with rumur, one line per configuration.
# MODEL_THREADS sets the checker's threads (0, the default, takes every core)
# and MODEL_CONFIGS a regex on the configuration names.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/model"
limit=300
threads=${MODEL_THREADS:-0}
only=${MODEL_CONFIGS:-.}
status=0

mkdir -p "$out"

# check NAME MODEL [CONST=VALUE ...]
check() {
  name=$1
  model=$2
  shift 2
  echo "$name" | grep -qE -- "$only" || return

  src="$out/$name.m"
  cp "$root/model/$model" "$src"
  for setting in "$@"; do
    const=${setting%%=*}
    value=${setting#*=}
    sed -i "s/^\(  $const: \)[^;]*;/\1$value;/" "$src"
    if ! grep -q "^  $const: $value;" "$src"; then
      echo "$name: FAIL (no constant $const in $model)"
      status=1
      return
    fi
  done

  if ! rumur --pack-state off --threads "$threads" --output "$out/$name.c" "$src" > "$out/$name.gen.log" 2>&1; then
    echo "$name: FAIL (rumur, see $out/$name.gen.log)"
    status=1
    return
  fi
  if ! cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c" > "$out/$name.cc.log" 2>&1; then
    echo "$name: FAIL (compile, see $out/$name.cc.log)"
    status=1
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  elapsed=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$out/$name.log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "$name: FAIL (over ${limit} s)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    echo "$name: FAIL (${states:-?} states, ${elapsed} s, see $out/$name.log)"
    status=1
  else
    echo "$name: PASS (${states} states, ${elapsed} s)"
  fi
}

check msg_ptr1_line1_cache0 msg.m PTRS=1 LINE1_CACHE=0
check msg_ptr2_line1_cache0 msg.m PTRS=2 LINE1_CACHE=0
check msg_amo_two msg.m PTRS=1 STORERS=2 AMO_CACHES=2
check msg_dma_line0 msg.m PTRS=1 IOP_LINES=1 LINE1_USED=0
check msg_dma_victim_read msg.m PTRS=1 STORERS=1 IOP_LINES=1 IOP_LINE_WRITES=false IOP_PARTIAL_WRITES=false
check msg_dma_victim_line msg.m PTRS=1 STORERS=1 IOP_LINES=1 IOP_READS=false IOP_PARTIAL_WRITES=false
check msg_dma_victim_partial msg.m PTRS=1 STORERS=1 IOP_LINES=1 IOP_READS=false IOP_LINE_WRITES=false
check pipe_trk3_buf2 pipe.m TRACKERS=3 LINE_BUFS=2
check sock_pipe_puts sock_pipe.m UPGRADES=false STALE_PUTS=false LINE1_ALL=false LINE1_SNOOPS=false
check sock_pipe_upgrades sock_pipe.m OWNER_PUTS=false STALE_PUTS=false LINE1_ALL=false LINE1_SNOOPS=false
check sock_pipe_snoops sock_pipe.m UPGRADES=false OWNER_PUTS=false STALE_PUTS=false LINE1_ALL=false LINE1_FWDGETS=false
check sock_line1 sock.m LINE1_USED=0 USERS0=1 USERS1=2 STORERS1=2
check sock_line1_home2 sock.m LINE1_USED=0 USERS0=2 USERS1=1 STORERS0=2
# Socket 0 only loads in the reset run to keep it within the limit. Its
# stores across a loss of the link are checked in sock_line1_drop.
check sock_line1_reset sock.m LINE1_USED=0 USERS0=1 USERS1=2 STORERS0=0 STORERS1=2 RESETS=true
check sock_line2 sock.m USERS0=1 USERS1=1 LINE1_CACHE0=2 LINE1_CACHE1=0
check sock_amo sock.m LINE1_USED=0 USERS0=1 USERS1=2 STORERS1=2 AMO_CACHES1=2
check sock_amo_reset sock.m LINE1_USED=0 USERS0=1 USERS1=2 AMO_CACHES1=1 RESETS=true
check sock_line1_drop sock.m LINE1_USED=0 USERS0=1 USERS1=2 STORERS1=1 DROPS=true DOWN_REQUESTS=false

exit $status
