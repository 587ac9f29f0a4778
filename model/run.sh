#!/bin/bash
# builds and runs every configuration of the murphi models, fails on any
# error, deadlock or a run past five minutes
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"

# name, model, then constant overrides
configs=(
  "pipe_w1 lsu_pipe NWORDS=1 S_OPS=2 P_OPS=1 DMA_OPS=1"
  "pipe_w2 lsu_pipe NWORDS=2 S_OPS=2 P_OPS=0 DMA_OPS=1"
  "pipe_fwd lsu_pipe NWORDS=1 S_OPS=4 P_OPS=0 DMA_OPS=0"
  "progress lsu_pipe NWORDS=1 VALUES=1 PROGRESS=true BOUND=12 S_OPS=4 P_OPS=0 DMA_OPS=2"
  "dma_queue lsu_pipe NWORDS=1 S_OPS=2 P_OPS=0 DMA_OPS=3"
  "msg dcache_msg OPS=2"
  "msg_err dcache_msg OPS=2 READ_ERR=true WRITE_ERR=true SC_OPS=false"
  "dpipe dcache_pipe OPS=2"
)

status=0
for config in "${configs[@]}"; do
  read -r name model overrides <<<"$config"
  source_file="$build/$name.m"
  cp "$here/$model.m" "$source_file"
  for override in $overrides; do
    sed -i "s/^  ${override%%=*}: .*;/  ${override%%=*}: ${override#*=};/" "$source_file"
  done
  if ! rumur "$source_file" -o "$build/$name.c" >"$build/$name.rumur.log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "$name: build failed"
    status=1
    continue
  fi
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -n 1)
  if [ "$rc" -eq 124 ]; then
    echo "$name: stopped after $limit s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$build/$name.log"; then
    echo "$name: failed ($(grep -m1 -A2 'error trace for' "$build/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//'))"
    status=1
  else
    echo "$name: passed, $states in $seconds s"
  fi
done
exit $status
