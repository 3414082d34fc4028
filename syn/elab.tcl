# elaboration check: latches, combinational loops, undriven and multiply driven nets
set build [lindex $argv 0]
set flist [lindex $argv 1]
set out [lindex $argv 2]
set blackboxes {}
foreach lib [lsort [glob $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/*_slow_1p08V_125C.lib]] {
  yosys read_liberty -lib $lib
  lappend blackboxes --blackboxed-module [regsub {_slow_1p08V_125C\.lib$} [file tail $lib] {}]
}
yosys read_slang -f $flist --top hhb_top -GBUILD=$build {*}$blackboxes
yosys hierarchy -check -top hhb_top
yosys proc
yosys flatten
yosys opt_clean
yosys tee -o $out/latches_$build.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys tee -o $out/stat_$build.txt stat
