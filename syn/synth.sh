#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-zvj_top}
src=${ZVJ_SYNTH_SRC:-/tmp/zvj_synth_src}

# Several syntheses of one top, with other parameters or cuts, need their own
# names (ZVJ_SYNTH_VARIANT) in the build folder (ZVJ_SYNTH_BUILD).
build=${ZVJ_SYNTH_BUILD:-$repo/build/synth}
variant=${ZVJ_SYNTH_VARIANT:-$top}

# ZVJ_RUN names a line of syn/pnr_runs.txt, which then sets the top, the
# grid, the cut and the parameters.
if [ -n "${ZVJ_RUN:-}" ]; then
  source "$repo/syn/pnr_run.sh"
  read_run "$ZVJ_RUN"
  export ZVJ_GRID=$grid ZVJ_CUT=$cut ZVJ_PARAMS=$params ZVJ_FILELIST=${ZVJ_FILELIST:-$filelist}
  variant=${ZVJ_SYNTH_VARIANT:-$ZVJ_RUN}
fi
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
/usr/bin/time -v -o "$build/$variant.time" \
  make -f "$flow/Makefile" \
    FLOW_HOME="$flow" \
    DESIGN_CONFIG="$src/syn/config.mk" \
    WORK_HOME="$build" \
    DESIGN_NAME="$top" \
    FLOW_VARIANT="$variant" \
    ZVJ_PARAMS="${ZVJ_PARAMS:-}" \
    ZVJ_CUT="${ZVJ_CUT:-}" \
    ZVJ_FILELIST="${ZVJ_FILELIST:-rtl/zvj.f}" \
    NUM_CORES=2 \
    synth 2>&1 | tee "$build/$variant.make.log"
grep -E "Elapsed|Maximum resident" "$build/$variant.time"

# TIMING
make -s -f "$flow/Makefile" \
  FLOW_HOME="$flow" \
  DESIGN_CONFIG="$src/syn/config.mk" \
  WORK_HOME="$build" \
  DESIGN_NAME="$top" \
  FLOW_VARIANT="$variant" \
  ZVJ_FILELIST="${ZVJ_FILELIST:-rtl/zvj.f}" \
  print-LIB_FILES | sed -n "s/^LIB_FILES: //p" >"$build/$variant.libs"

ZVJ_TOP=$top \
ZVJ_LIBS=$(cat "$build/$variant.libs") \
ZVJ_NETLIST=$build/results/asap7/zvj/$variant/1_2_yosys.v \
ZVJ_SDC=$src/syn/zvj.sdc \
ZVJ_REPORTS=$build/reports/asap7/zvj/$variant \
  sta -no_splash -exit "$repo/syn/sta.tcl" | tee "$build/$variant.sta.log"
