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

# timing to and from each hardened child, for figures.py: the models of the
# child that are loaded, and the worst slack of the paths that end at its
# inputs and of those that leave its outputs at each corner
if {[info exists ::env(PNR_CHILD_MODULES)] && [llength $::env(PNR_CHILD_MODULES)] > 0} {
  set report [open $::env(REPORTS_DIR)/6_children.rpt w]
  foreach module $::env(PNR_CHILD_MODULES) {
    foreach lib_cell [get_lib_cells -quiet */$module] {
      puts $report [format "model %s %s" $module [get_property $lib_cell filename]]
    }
  }
  foreach inst [[ord::get_db_block] getInsts] {
    set module [[$inst getMaster] getName]
    if {[lsearch -exact $::env(PNR_CHILD_MODULES) $module] < 0} {
      continue
    }
    set cell [get_cells [$inst getName]]
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    set outputs [get_pins -of_objects $cell -filter "direction == output"]
    foreach {corner check} {slow max fast min} {
      set slacks {}
      foreach {kind option pins} [list inputs -to $inputs outputs -through $outputs] {
        set paths [find_timing_paths $option $pins -scenes $corner -path_delay $check \
          -group_path_count 1000 -endpoint_path_count 1]
        if {[llength $paths] == 0} {
          lappend slacks $kind none
          continue
        }
        set worst [get_property [lindex $paths 0] slack]
        foreach path $paths {
          set worst [expr {min($worst, [get_property $path slack])}]
        }
        lappend slacks $kind [format "%.3f" $worst] paths [llength $paths]
      }
      puts $report [format "child %s %s %s %s %s" [$inst getName] $module $corner $check $slacks]
    }
  }
  close $report
}
