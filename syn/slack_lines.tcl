# SLACK LINES
# zvj_slack_lines CORNER gives the lines that syn/pnr_report.py reads for one
# corner: worst slack and total negative slack for setup and hold, and the
# worst hold slack of the paths that start at an input port and of those
# that end at an output port, which check the minimum port delays of
# syn/zvj.sdc. A run with no such port or path gives "none", which the
# report refuses. Sourced by syn/final_report.tcl and syn/retime.tcl.
proc zvj_port_hold {scene side ports} {
  if {![llength $ports]} {
    return none
  }
  set path_ends [find_timing_paths $side $ports -path_delay min \
                   -scenes $scene -group_path_count 1 -sort_by_slack]
  if {![llength $path_ends]} {
    return none
  }
  return [sta::format_time [[lindex $path_ends 0] slack] 1]
}

proc zvj_slack_lines {corner} {
  set scene [sta::find_scene $corner]
  set lines {}
  foreach {check min_max} {setup max hold min} {
    lappend lines [format "%s %s wns %s tns %s" $corner $check \
      [sta::format_time [sta::worst_slack_scene $scene $min_max] 1] \
      [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 1]]
  }
  lappend lines [format "%s hold from inputs wns %s" $corner \
    [zvj_port_hold $scene -from [all_inputs -no_clocks]]]
  lappend lines [format "%s hold to outputs wns %s" $corner \
    [zvj_port_hold $scene -to [all_outputs]]]
  return $lines
}
