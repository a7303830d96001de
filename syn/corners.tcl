# Setup and hold at each corner after routing, read by make pnr-report

set corners_file [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup_wns [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set setup_tns [expr {[sta::total_negative_slack_scene_cmd $scene max] * 1e12}]
  set hold_wns [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  set hold_tns [expr {[sta::total_negative_slack_scene_cmd $scene min] * 1e12}]
  puts $corners_file [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner $setup_wns $setup_tns $hold_wns $hold_tns]
}
close $corners_file
