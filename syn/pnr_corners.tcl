# Slack per corner of the routed design, for scripts/pnr_report.py. The flow's
# own final report gives only the worst over both corners.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set path $::env(REPORTS_DIR)/pls_corners.rpt
set report [open $path w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set wns [sta::format_time [sta::worst_slack_scene $scene $min_max] 1]
    set tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 1]
    puts $report "slack $corner $check wns $wns tns $tns"
  }
}
close $report

# POWER
foreach corner $::env(CORNERS) {
  set report [open $path a]
  puts $report "power $corner"
  close $report
  report_power -corner $corner >> $path
}
