#!/bin/bash
# builds and runs every configuration of the murphi models, fails on any
# error, deadlock or a run past five minutes. with the argument "mutants" it
# runs the planted faults instead, each on a copy of its model, and fails when
# one of them is not caught by the check it names
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$here/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-3}
mkdir -p "$build"

# name, model, then constant overrides
configs=(
  "pipe_w1 lsu_pipe NWORDS=1 S_OPS=2 P_OPS=1 DMA_OPS=1"
  "pipe_w2 lsu_pipe NWORDS=2 S_OPS=2 P_OPS=0 DMA_OPS=1"
  "pipe_fwd lsu_pipe NWORDS=1 S_OPS=4 P_OPS=0 DMA_OPS=0"
  "progress lsu_pipe NWORDS=1 VALUES=1 PROGRESS=true BOUND=12 S_OPS=4 P_OPS=0 DMA_OPS=2"
  "dma_queue lsu_pipe NWORDS=1 S_OPS=2 P_OPS=0 DMA_OPS=3"
  "ecc_w1 lsu_pipe NWORDS=1 S_OPS=2 P_OPS=1 DMA_OPS=0 ERRORS=1"
  "ecc_w2 lsu_pipe NWORDS=2 S_OPS=2 P_OPS=0 DMA_OPS=0 ERRORS=1"
  "ecc_primary lsu_pipe NWORDS=1 S_OPS=1 P_OPS=2 DMA_OPS=1 ERRORS=1"
  "ecc_dma lsu_pipe NWORDS=1 S_OPS=2 P_OPS=0 DMA_OPS=2 ERRORS=1"
  "msg dcache_msg OPS=2"
  "msg_err dcache_msg OPS=2 READ_ERR=true WRITE_ERR=true SC_OPS=false"
  "dpipe dcache_pipe OPS=2"
)

# name, configuration, the checks of which one must fail, then the sed edit
mutants=(
  "drain_reads_ahead#pipe_w1#no write lost#s/ & !rmw_ahead(c, e) then/ \& (sb[c][e].strb != FULL | !rmw_ahead(c, e)) then/;s/^\( *elsif sb\[c\]\[e\]\.stage != RMW_IDLE & write_done & writer != WR_SCRUB\)$/\1 \& writer != drain_writer(c)/"
  "drain_writes_ahead#pipe_w1#store drained out of order|no write lost#s/ & !rmw_ahead(c, e) then/ then/;s/^\( *elsif sb\[c\]\[e\]\.stage != RMW_IDLE & write_done & writer != WR_SCRUB\)$/\1 \& writer != drain_writer(c)/"
  "drain_merge_unwatched#pipe_w1#no write lost#s/elsif sb\[c\]\[e\]\.stage != RMW_IDLE & write_done/elsif sb[c][e].stage = RMW_MERGED \& write_done/"
  "dma_merge_unwatched#pipe_w1#no write lost#s/elsif dma_rmw\.stage != RMW_IDLE & write_done/elsif dma_rmw.stage = RMW_MERGED \& write_done/"
  "drain_no_restart#pipe_w1#no write lost#s/& write_word = sb\[c\]\[e\]\.word then/\& false then/"
  "dma_no_restart#pipe_w1#no write lost#s/& write_word = dma\.word then/\& false then/"
  "primary_no_hold#pipe_w1#primary read-modify-write restarted#s/if !found & c = 0 & sb\[c\]\[0\]\.valid/if false \& sb[c][0].valid/"
  "scrub_not_cancelled#ecc_dma#scrub wrote a stale value#s/if scrub\.valid & write_done & writer != WR_SCRUB & write_word = scrub\.word then/if false then/"
  "scrub_loads_over_write#ecc_dma#scrub wrote a stale value#s/ & !(write_done & write_word = scrub_cand\.word) then/ then/"
  "scrub_clears_reservation#ecc_w1#reservation cleared by a scrub#s/(writer = WR_DMA | (writer = WR_DRAIN0/(writer = WR_DMA | writer = WR_SCRUB | (writer = WR_DRAIN0/"
  "forward_oldest#pipe_fwd#forwarded load value#s/overlaps(sb\[ex2\.ctx\]\[e\]\.strb, ex2\.strb) then/overlaps(sb[ex2.ctx][e].strb, ex2.strb) \& !hit then/"
  "skid_overtakes#dma_queue#dma request lost#/^  -- dma request and skid registers/,/^  -- ex2 answer/s/^  if !dma\.valid | dma_finish then$/  if !dma.valid | dma_finish | dma_skid.valid then/"
  "port_accepts_when_full#dma_queue#dma request lost#s/^  dma_accept := dma_port\.valid & !dma_skid\.valid;/  dma_accept := dma_port.valid;/"
)

# writes the model of a configuration, with an optional sed edit, builds it
# and runs it; leaves the log in $build/$name.log and the exit code in rc
build_and_run() {
  local name=$1 model=$2 overrides=$3 edit=$4
  local source_file="$build/$name.m"
  cp "$here/$model.m" "$source_file"
  for override in $overrides; do
    sed -i "s/^  ${override%%=*}: .*;/  ${override%%=*}: ${override#*=};/" "$source_file"
  done
  if [ -n "$edit" ]; then
    cp "$source_file" "$build/$name.orig.m"
    sed -i "$edit" "$source_file"
    if cmp -s "$source_file" "$build/$name.orig.m"; then
      echo "$name: edit does not apply"
      rc=2
      return
    fi
  fi
  if ! rumur --threads "$threads" "$source_file" -o "$build/$name.c" >"$build/$name.rumur.log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "$name: build failed"
    rc=2
    return
  fi
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
}

config_of() {
  local config
  for config in "${configs[@]}"; do
    if [ "${config%% *}" = "$1" ]; then
      echo "$config"
      return
    fi
  done
}

status=0
if [ "${1:-}" = mutants ]; then
  for mutant in "${mutants[@]}"; do
    IFS='#' read -r name config check edit <<<"$mutant"
    read -r _ model overrides <<<"$(config_of "$config")"
    build_and_run "mutant_$name" "$model" "$overrides" "$edit"
    if [ "$rc" -eq 2 ]; then
      status=1
    elif caught=$(grep -Eo "$check" "$build/mutant_$name.log" | head -n 1) && [ -n "$caught" ]; then
      echo "$name: caught by \"$caught\" in $config after $seconds s"
    else
      echo "$name: not caught in $config (exit $rc)"
      status=1
    fi
  done
  exit $status
fi

for config in "${configs[@]}"; do
  read -r name model overrides <<<"$config"
  build_and_run "$name" "$model" "$overrides" ""
  if [ "$rc" -eq 2 ]; then
    status=1
    continue
  fi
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
