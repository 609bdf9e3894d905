#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$repo/build/gatesim/zvj_top_small.v}
work=$(dirname "$out")/flow
src=$work/src
flow=${FLOW_HOME:-/opt/orfs/flow}

# Another top is synthesized with its own file list, parameters and name,
# beside its netlist, so two runs never share a snapshot.
top=${ZVJ_GATESIM_TOP:-zvj_top}
filelist=${ZVJ_FILELIST:-rtl/zvj.f}
params=${ZVJ_PARAMS:-}
grid=${ZVJ_GRID:-small}
variant=${ZVJ_GATESIM_VARIANT:-gatesim_small}
label=${ZVJ_GATESIM_LABEL:-16 x 24}
results=$work/results/asap7/zvj/$variant

# yosys abc hangs with a long TMPDIR or with TERM unset
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

# SOURCE SNAPSHOT
# The flow reads a copy, so the working tree can change under the run, and
# old results are removed so the netlist always comes from this snapshot.
mkdir -p "$src"
rsync -a --delete --exclude build --exclude .git "$repo/" "$src/"
git -C "$repo" describe --always --dirty >"$work/revision"
rm -rf "$results" "$work/logs/asap7/zvj/$variant" "$work/objects/asap7/zvj/$variant"

# SYNTHESIS
make -f "$flow/Makefile" \
  FLOW_HOME="$flow" \
  DESIGN_CONFIG="$src/syn/config.mk" \
  WORK_HOME="$work" \
  DESIGN_NAME="$top" \
  FLOW_VARIANT="$variant" \
  ZVJ_FILELIST="$filelist" \
  ZVJ_PARAMS="$params" \
  ZVJ_GRID="$grid" \
  NUM_CORES=2 \
  "$results/1_2_yosys.v" >"$work/make.log" 2>&1 || {
  tail -n 30 "$work/make.log" >&2
  exit 1
}

cp "$results/1_2_yosys.v" "$out"

# CELL COUNT
stat=$work/reports/asap7/zvj/$variant/synth_stat.txt
cells=$(awk '/=== design hierarchy ===/ { top = 1 } top && / cells$/ { print $1; exit }' "$stat")
test -n "$cells"
macros=$(grep -c '^ *fakeram7_[0-9x]* ' "$out" || true)
echo "$top $label: $cells cells, of them $macros RAM macros" | tee "$(dirname "$out")/cells"
