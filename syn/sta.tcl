# usage: openroad -no_splash -exit syn/sta.tcl, with SYNTH_DIR set to the synthesis output
set out $::env(SYNTH_DIR)
set top [expr {[info exists ::env(SYNTH_TOP)] ? $::env(SYNTH_TOP) : "hhb_top"}]

source [file join [file dirname [info script]] read_netlist.tcl]
read_sdc [file join [file dirname [info script]] hhb_top.sdc]
set soft_reset_driver [get_pins -quiet -of_objects [get_nets -quiet soft_rst] -filter "direction == output"]
set soft_reset [llength [get_cells -quiet -of_objects $soft_reset_driver -filter "ref_name =~ sg13g2_*df*"]]

# gain-based buffering, because without cell locations the plain repair
# leaves flop outputs with several hundred loads
set_max_fanout 16 [current_design]
set_max_transition 1.0 [current_design]
repair_design -pre_placement

report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 \
  -format end > $out/sta_endpoints.txt
report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 \
  -format summary > $out/sta_paths.txt
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} \
  -digits 3 > $out/sta_worst.txt
set slack [worst_slack -max]
set tns [total_negative_slack -max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0]]
set report [open $out/sta_slack.txt w]
puts $report "worst_slack [format %.3f $slack]"
puts $report "total_negative_slack [format %.3f $tns]"
puts $report "failing_endpoints $failing"
puts $report "soft_reset_flops $soft_reset"
close $report
