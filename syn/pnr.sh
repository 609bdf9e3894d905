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
  flow_args "$build"
  /usr/bin/time -v -o "$build/time.log" \
    "${flow_make[@]}" NUM_CORES="${ZVJ_PNR_CORES:-$(nproc)}" "$target" \
    >"$build/make.log" 2>&1
  grep -E "Elapsed|Maximum resident" "$build/time.log"
done
