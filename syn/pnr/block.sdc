set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# Ports at the chip boundary keep the budget of the chip: 30 % of the period
# for the neighbour and its wiring, and 0.5 ns as its shortest path.
set chip_max [expr {0.3 * $clk_period}]
set chip_min 0.5

# Ports between blocks: the driving block may take 35 % of the period from
# its register to its output pin and 10 % is left to the wire, so the
# receiving block sees its inputs arrive at 45 %. A ready may depend on the
# data inputs of its stream, so ready outputs are due at 60 % and ready
# inputs arrive at 70 %. Both sides keep at least 0.3 ns for hold.
set block_out [expr {0.35 * $clk_period}]
set ready_out [expr {0.6 * $clk_period}]
set block_wire [expr {0.1 * $clk_period}]
set block_min 0.3

# The soft reset leaves its flop in hhb_ctl within 20 % of the period, the
# block's own clock tree included, and its buffer tree across the die takes
# 10 %, so it arrives with rst_n at 30 %. A block may then pass it on to an
# output within the output budget.
set reset_out [expr {0.2 * $clk_period}]
set reset_in [expr {0.3 * $clk_period}]

# A hardened child takes every data input straight from a flop of its parent,
# which may take 20 % of the period for its clock tree, the flop and the wire
# to the pin. The parent times each such path whole, through the child's model.
set child_in [expr {0.2 * $clk_period}]
set is_child [expr {[info exists ::env(PNR_IS_CHILD)] && $::env(PNR_IS_CHILD)}]

set chip_names {}
set chip_patterns rst_n
if {[info exists ::env(PNR_CHIP_PORTS)]} {
  lappend chip_patterns {*}$::env(PNR_CHIP_PORTS)
}
foreach pattern $chip_patterns {
  foreach port [get_ports -quiet $pattern] {
    lappend chip_names [get_full_name $port]
  }
}

proc port_kind {port chip_names} {
  set name [get_full_name $port]
  if {$name eq "soft_rst"} {
    return reset
  } elseif {[lsearch -exact $chip_names $name] >= 0} {
    return chip
  } elseif {[string match *ready $name]} {
    return ready
  }
  return block
}

set data_inputs [all_inputs -no_clocks]
foreach port $data_inputs {
  switch [port_kind $port $chip_names] {
    chip {
      set_input_delay -clock clk -max $chip_max $port
      set_input_delay -clock clk -min $chip_min $port
    }
    reset {
      set_input_delay -clock clk -max $reset_in $port
      set_input_delay -clock clk -min $block_min $port
    }
    ready {
      set_input_delay -clock clk -max [expr {$ready_out + $block_wire}] $port
      set_input_delay -clock clk -min $block_min $port
    }
    block {
      if {$is_child} {
        set_input_delay -clock clk -max $child_in $port
      } else {
        set_input_delay -clock clk -max [expr {$block_out + $block_wire}] $port
      }
      set_input_delay -clock clk -min $block_min $port
    }
  }
}
foreach port [all_outputs] {
  switch [port_kind $port $chip_names] {
    chip {
      set_output_delay -clock clk -max $chip_max $port
      set_output_delay -clock clk -min $chip_min $port
    }
    reset {
      set_output_delay -clock clk -max [expr {$clk_period - $reset_out}] $port
      set_output_delay -clock clk -min [expr {-$block_min}] $port
    }
    ready {
      set_output_delay -clock clk -max [expr {$clk_period - $ready_out}] $port
      set_output_delay -clock clk -min [expr {-$block_min}] $port
    }
    block {
      set_output_delay -clock clk -max [expr {$clk_period - $block_out}] $port
      set_output_delay -clock clk -min [expr {-$block_min}] $port
    }
  }
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]
