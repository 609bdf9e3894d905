# RETIME
# Times the final database of a layout run against syn/zvj.sdc of the tree
# that holds this script, which may differ from the SDC the run was laid out
# with, and prints the slack lines of syn/final_report.tcl per corner.
# Run by syn/pnr_retime.sh through the flow's "run" target.
set zvj_syn [file dirname [file normalize [info script]]]
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_sdc $zvj_syn/zvj.sdc
source $zvj_syn/reset_timing.tcl
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
source $zvj_syn/slack_lines.tcl

foreach corner [sta::scenes] {
  puts [join [zvj_slack_lines $corner] \n]
}
