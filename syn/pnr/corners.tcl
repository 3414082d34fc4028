# setup and hold per corner, after extraction, for figures.py
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set wns [sta::worst_slack -corner $corner -$check]
    set tns [sta::total_negative_slack -corner $corner -$check]
    puts $report [format "%s %s worst_slack %.3f total_negative_slack %.3f" $corner $check $wns $tns]
  }
}
close $report
