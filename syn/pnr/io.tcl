# the reset inputs sit beside the outputs that they reach through logic alone,
# because such a path has only 5 % of the period between the two budgets
set reset_ports [get_ports -quiet {rst_n soft_rst}]
set reset_group {}
foreach port $reset_ports {
  lappend reset_group [get_full_name $port]
}

# a block inside a unit takes its reset from a register and has no such path
if {[llength $reset_ports] > 0} {
  foreach port [all_outputs] {
    if {[llength [find_timing_paths -from $reset_ports -to $port]] > 0} {
      lappend reset_group [get_full_name $port]
    }
  }
}
if {[llength $reset_group] > [llength $reset_ports]} {
  puts "reset pin group: $reset_group"
  set_io_pin_constraint -group -order -pin_names $reset_group
}
