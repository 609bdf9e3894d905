#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
target=${ZVJ_PNR_TARGET:-finish}

# yosys abc hangs with a long TMPDIR or with TERM unset
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

source "$repo/syn/pnr_run.sh"

runs=("$@")
if [ ${#runs[@]} = 0 ]; then
  mapfile -t runs < <(sed -e 's/#.*//' -e '/^\s*$/d' "$repo/syn/pnr_runs.txt" | awk '{print $1}')
fi

for run in "${runs[@]}"; do
  read_run "$run"
  build=$repo/build/pnr/$run

  # SOURCE SNAPSHOT
  # Each run lays out a copy, so the working tree can change under it.
  rm -rf "$build"
  mkdir -p "$build/src"
  rsync -a --exclude build --exclude .git "$repo/" "$build/src/"
  git -C "$repo" describe --always --dirty >"$build/revision"

  # FLOW
  cd "$build"
  /usr/bin/time -v -o "$build/time.log" \
    make -f "$flow/Makefile" \
      FLOW_HOME="$flow" \
      DESIGN_CONFIG="$build/src/syn/config.mk" \
      WORK_HOME="$build" \
      FLOW_VARIANT="$run" \
      DESIGN_NAME="$top" \
      ZVJ_GRID="$grid" \
      ZVJ_PARAMS="$params" \
      ZVJ_CUT="$cut" \
      ZVJ_FILELIST="$filelist" \
      CORE_UTILIZATION="$util" \
      NUM_CORES="${ZVJ_PNR_CORES:-$(nproc)}" \
      "$target" >"$build/make.log" 2>&1
  grep -E "Elapsed|Maximum resident" "$build/time.log"
done
