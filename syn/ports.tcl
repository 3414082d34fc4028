# usage: openroad -no_splash -exit syn/ports.tcl, with SYNTH_DIR and SYNTH_TOP set
# lists every path from an input port to an output port without a register
set out $::env(SYNTH_DIR)
set top $::env(SYNTH_TOP)

proc fail {message} {
  puts "ports: $message"
  exit 1
}

if {[catch {
  source [file join [file dirname [info script]] read_netlist.tcl]
} message]} {
  fail "cannot read the netlist of $top: $message"
}

# zero port delays, so the arrival at an output is the delay through the unit
# no exception is read, so no path is hidden by a false path
create_clock -name clk -period 12.5 [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk 0 $inputs
set_output_delay -clock clk 0 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.006 [all_outputs]

# the buffering of make synth, without it a reset input drives every flop of
# the unit from one pin
set_max_fanout 16 [current_design]
set_max_transition 1.0 [current_design]
repair_design -pre_placement

set input_names [dict create]
foreach port $inputs {
  dict set input_names [get_full_name $port] 1
}

proc bus {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

set report [open $out/ports.txt w]
set count 0
set groups [dict create]
foreach port [all_outputs] {
  set output_name [get_full_name $port]
  if {[catch {get_fanin -to $port -startpoints_only -flat} fanin]} {
    fail "fanin of $output_name: $fanin"
  }
  foreach start $fanin {
    set input_name [get_full_name $start]
    if {![dict exists $input_names $input_name]} {
      continue
    }
    set paths [find_timing_paths -from [get_ports $input_name] -to $port -path_delay max]
    if {[llength $paths] != 1} {
      fail "no timed path from $input_name to $output_name"
    }
    set points [get_property [lindex $paths 0] points]
    set delay [get_property [lindex $points end] arrival]
    puts $report [format "comb %s %s %.3f" $input_name $output_name $delay]
    incr count

    set key [list [bus $input_name] [bus $output_name]]
    if {[dict exists $groups $key]} {
      lassign [dict get $groups $key] bits worst
      dict set groups $key [list [expr {$bits + 1}] [expr {max($worst, $delay)}]]
    } else {
      dict set groups $key [list 1 $delay]
    }
  }
}
puts $report "paths $count"
close $report

# one line per pair of buses for the log
foreach key [lsort [dict keys $groups]] {
  lassign [dict get $groups $key] bits worst
  puts [format "ports: %s -> %s, %d bit pairs, worst %.3f ns" {*}$key $bits $worst]
}
puts "ports: $count combinational paths from an input port to an output port of $top"
