# SLACK PER CORNER, PORT HOLD AND ROUTED NETS
# The flow's metrics keep only the worst corner and count nets, not routed
# nets, so both are written here for syn/pnr_report.py.
source [file join [file dirname [info script]] slack_lines.tcl]
set final_report [open $::env(REPORTS_DIR)/zvj_final.rpt w]
foreach corner [sta::scenes] {
  puts $final_report [join [zvj_slack_lines $corner] \n]
}

set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $final_report "nets routed $routed_nets of $signal_nets"
close $final_report
