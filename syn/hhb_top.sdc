set period 12.5
create_clock -name clk -period $period [get_ports clk]

# The neighbours on the die (channelizer, APB bridge, stream sink) launch and
# capture in registers on the same clock. 30 % of the period is left to
# their clock-to-output and the wiring, and 0.5 ns is their shortest path.
set io_max [expr {0.3 * $period}]
set io_min 0.5
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.006 [all_outputs]

# rst_n and the soft reset drive every unit unbuffered until placement, so
# only data paths are timed here. Their own timing is closed after buffering.
# The soft reset flop is renamed after the port it drives, so the exception
# goes through the soft_rst net instead.
set_false_path -from [get_ports rst_n]
set_false_path -through [get_nets soft_rst]
