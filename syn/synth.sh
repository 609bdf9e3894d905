#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-zvj_top}
src=${ZVJ_SYNTH_SRC:-/tmp/zvj_synth_src}
build=$repo/build/synth
flow=${FLOW_HOME:-/opt/orfs/flow}

# yosys abc hangs with a long TMPDIR or with TERM unset
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

# SOURCE SNAPSHOT
# Synthesis runs on a copy so the working tree can change under a long run.
# Two runs must not share the copy, because each one refreshes it.
if [ "$src" != "$repo" ]; then
  mkdir -p "$src"
  rsync -a --delete --exclude build "$repo/" "$src/"
fi

# SYNTHESIS
mkdir -p "$build"
cd "$build"
/usr/bin/time -v -o "$build/$top.time" \
  make -f "$flow/Makefile" \
    FLOW_HOME="$flow" \
    DESIGN_CONFIG="$src/syn/config.mk" \
    WORK_HOME="$build" \
    DESIGN_NAME="$top" \
    FLOW_VARIANT="$top" \
    NUM_CORES=2 \
    synth 2>&1 | tee "$build/$top.make.log"
grep -E "Elapsed|Maximum resident" "$build/$top.time"

# TIMING
make -s -f "$flow/Makefile" \
  FLOW_HOME="$flow" \
  DESIGN_CONFIG="$src/syn/config.mk" \
  WORK_HOME="$build" \
  DESIGN_NAME="$top" \
  FLOW_VARIANT="$top" \
  print-LIB_FILES | sed -n "s/^LIB_FILES: //p" >"$build/$top.libs"

ZVJ_TOP=$top \
ZVJ_LIBS=$(cat "$build/$top.libs") \
ZVJ_NETLIST=$build/results/asap7/zvj/$top/1_2_yosys.v \
ZVJ_SDC=$src/syn/zvj.sdc \
ZVJ_REPORTS=$build/reports/asap7/zvj/$top \
  sta -no_splash -exit "$repo/syn/sta.tcl" | tee "$build/$top.sta.log"
