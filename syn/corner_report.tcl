# SLACK PER CORNER
# The flow's metrics keep only the worst corner, so each corner is written
# here for syn/pnr_report.py.
set corner_report [open $::env(REPORTS_DIR)/zvj_corners.rpt w]
foreach corner [sta::scenes] {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    puts $corner_report [format "%s %s wns %s tns %s" $corner $check \
      [sta::format_time [sta::worst_slack_scene $scene $min_max] 1] \
      [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 1]]
  }
}
close $corner_report
