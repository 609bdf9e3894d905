#!/usr/bin/env bash
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
netlist=${1:-$repo/build/gatesim/zvj_top_small.v}
depth=${ZVJ_X_DEPTH:-3}
out=$repo/build/gatesim/xtrace
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell

mkdir -p "$out"
rm -f "$out/zvj_gate_reset_tb.vvp"

# PROBES
# Index order is the bit order of the control vector in the testbench.
python3 "$repo/dv/gatesim/x_cone.py" "$netlist" "$out/zvj_x_probes.vh" "$depth" \
  7=o_gt_valid 6=o_gt_first 5=o_gt_last 4=o_daq_tvalid 3=o_daq_tlast 2=o_busy 1=o_pready 0=o_pslverr

# RUN
iverilog -g2012 -DZVJ_X_PROBES -I "$out" -o "$out/zvj_gate_reset_tb.vvp" -s zvj_gate_reset_tb \
  "$repo/dv/gatesim/zvj_gate_reset_tb.v" "$netlist" \
  "$repo/dv/models/fakeram7_256x256.v" "$repo/dv/models/fakeram7_64x256.v" \
  "$cells"/*RVT*.v "$cells/empty.v" 2>&1 | grep -v "sorry: ifnone with an edge-sensitive path" || true
test -s "$out/zvj_gate_reset_tb.vvp"
vvp -n "$out/zvj_gate_reset_tb.vvp" | tee "$out/reset.log"
