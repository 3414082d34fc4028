# reads the cells, the SRAM macros and the netlist $out/$top.v at the slow corner
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

read_lef $libs/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $libs/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $libs/sg13g2_sram/lef/*.lef]] {
  read_lef $lef
}
read_liberty $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $libs/sg13g2_sram/lib/*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
