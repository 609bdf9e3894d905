#!/usr/bin/env bash
# Times the final database of each named layout run (build/pnr/NAME) against
# syn/zvj.sdc of this tree with syn/retime.tcl, without laying it out again,
# and writes the slack lines to build/pnr/NAME/retime.txt.
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
flow=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
export TERM=${TERM:-dumb}
source "$repo/syn/pnr_run.sh"

[ $# -gt 0 ] || { echo "usage: syn/pnr_retime.sh RUN [RUN ...]" >&2; exit 1; }
for run in "$@"; do
  read_run "$run"
  build=$repo/build/pnr/$run
  [ -f "$build/results/asap7/zvj/$run/6_final.odb" ] || { echo "no final database for $run" >&2; exit 1; }
  cd "$build"
  flow_args "$build"
  "${flow_make[@]}" RUN_SCRIPT="$repo/syn/retime.tcl" RUN_LOG_NAME_STEM=retime \
    run >"$build/retime.log" 2>&1
  grep -E "^(WC|BC) (setup|hold) " "$build/retime.log" | tee "$build/retime.txt"
  [ -s "$build/retime.txt" ] || { echo "retime of $run: no slack lines" >&2; exit 1; }
  for corner in $(cut -d' ' -f1 "$build/retime.txt" | sort -u); do
    [ "$(grep -c "^$corner " "$build/retime.txt")" = 4 ] || { echo "retime of $run: expected 4 slack lines at $corner" >&2; exit 1; }
  done
  ! grep -q " none$" "$build/retime.txt" || { echo "retime of $run: a port side has no timed path" >&2; exit 1; }
done
