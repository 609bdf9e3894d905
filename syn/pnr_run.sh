# Sourced by syn/pnr.sh, syn/pnr_retime.sh and syn/synth.sh. read_run NAME
# sets top, grid, util, cut (module names separated by spaces) and params
# from that line of syn/pnr_runs.txt, and fails on a name that is not there.
# filelist is rtl/zvj_topo.f for zvj_topo and its units and rtl/zvj.f for
# every other top. flow_args BUILD then sets flow_make, the flow's make
# command for that run in BUILD, to which a caller adds a target.
read_run() {
  local line
  line=$(sed -e 's/#.*//' "$repo/syn/pnr_runs.txt" | awk -v r="$1" '$1 == r')
  if [ -z "$line" ]; then
    echo "no run named $1 in syn/pnr_runs.txt" >&2
    return 1
  fi
  read -r _ top grid util cut params <<<"$line"
  [ "$cut" != - ] || cut=""
  cut=${cut//,/ }
  params=${params:-}
  filelist=rtl/zvj.f
  [[ "$top" != zvj_topo* ]] || filelist=rtl/zvj_topo.f
}

flow_args() {
  flow_make=(make -f "$flow/Makefile"
    FLOW_HOME="$flow"
    DESIGN_CONFIG="$1/src/syn/config.mk"
    WORK_HOME="$1"
    FLOW_VARIANT="$run"
    DESIGN_NAME="$top"
    ZVJ_GRID="$grid"
    ZVJ_PARAMS="$params"
    ZVJ_CUT="$cut"
    ZVJ_FILELIST="$filelist"
    CORE_UTILIZATION="$util")
}
