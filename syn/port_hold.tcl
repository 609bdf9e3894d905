# PORT HOLD
# zvj_port_hold_lines SCENE prints two lines for one corner: the worst hold
# slack of the paths that start at an input port and of those that end at an
# output port, the checks of the minimum port delays of syn/zvj.sdc. A run
# with no such port or path gives "none", which syn/pnr_report.py refuses. Sourced
# by syn/final_report.tcl and syn/retime.tcl.
proc zvj_port_hold {scene side ports} {
  if {![llength $ports]} {
    return none
  }
  set worst ""
  foreach path_end [find_timing_paths $side $ports -path_delay min \
                      -scenes $scene -group_path_count 1 -sort_by_slack] {
    set slack [$path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [sta::format_time $worst 1]
}

proc zvj_port_hold_lines {corner} {
  set scene [sta::find_scene $corner]
  return [list \
    [format "%s hold from inputs wns %s" $corner \
       [zvj_port_hold $scene -from [all_inputs -no_clocks]]] \
    [format "%s hold to outputs wns %s" $corner \
       [zvj_port_hold $scene -to [all_outputs]]]]
}
