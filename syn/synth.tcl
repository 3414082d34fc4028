# usage: yosys -c syn/synth.tcl -- <build> <file list> <output folder> [top]
yosys -import

set build [lindex $argv 0]
set flist [lindex $argv 1]
set out [lindex $argv 2]
set top [expr {[llength $argv] > 3 ? [lindex $argv 3] : "hhb_top"}]
set units {hhb_ctl hhb_rsmp hhb_tim hhb_acq hhb_trk hhb_dil hhb_ldpc hhb_out}
set flop_bits 4096
set period_ps 12500

set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macro_libs [lsort [glob $libs/sg13g2_sram/lib/*_slow_1p08V_125C.lib]]
set dont_use {}
foreach cell {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} {
  lappend dont_use -dont_use $cell
}

# macros are black boxes taken from their liberty views
set blackboxes {}
foreach lib $macro_libs {
  read_liberty -lib $lib
  lappend blackboxes --blackboxed-module [regsub {_slow_1p08V_125C\.lib$} [file tail $lib] {}]
}
read_liberty -lib $cell_lib

read_slang -f $flist --top $top -GBUILD=$build -D SYNTHESIS --keep-hierarchy \
  --ignore-assertions {*}$blackboxes
setattr -unset init
hierarchy -check -top $top

# unit boundaries are kept for the statistics, everything below is flattened
foreach module [tee -q -s result.string ls] {
  foreach unit $units {
    if {[regexp "^\\\\?${unit}(\\\$.*)?\$" [string trim $module]]} {
      setattr -mod -set keep_hierarchy 1 [string trim $module]
    }
  }
}

synth -top $top -flatten -noabc -run :fine

# stores left as memories must be small enough for flops, tables become logic
set report [open $out/memories.txt w]
set oversized 0
set count 0
foreach cell [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$cell eq ""} continue
  set module [lindex [split $cell /] 0]
  set name [join [lrange [split $cell /] 1 end] /]
  set size [rtlil::get_param -uint $module $name SIZE]
  set width [rtlil::get_param -uint $module $name WIDTH]
  set bits [expr {$size * $width}]
  set kind [expr {[rtlil::get_param -uint $module $name WR_PORTS] ? "ram" : "rom"}]
  puts $report "$kind $cell $size x $width $bits"
  incr count
  if {$kind eq "ram" && $bits > $flop_bits} {
    set oversized 1
  }
}
puts $report "memories $count"
close $report
if {$oversized} {
  error "memories over $flop_bits bits left for flops, see $out/memories.txt"
}

# memories to flops and generic gates
opt -fast -full
memory_map
opt -fast
techmap -map +/techmap.v -map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# one cleanup pass on the gates, because the opt loop removes only a few flop
# bits per round on about 900,000 cells and ABC does the rest
opt_expr
opt_merge
opt_dff
opt_clean -purge
dfflibmap -liberty $cell_lib {*}$dont_use
opt_clean
yosys rename -wire t:sg13g2_*df*
setundef -zero

# delay mapping without the SAT sweeps of the default script, which are slow
# on the carry trees. ABC does no buffering, because its buffer pass puts a
# large buffer on about half the nets here and OpenROAD buffers by gain instead.
set abc_script "+strash;dc2;&get -n;&dch -f;&nf {D};&put"
abc -script $abc_script -liberty $cell_lib {*}$dont_use -D $period_ps
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
splitnets
opt_clean -purge

# no memories, latches or generic cells may be left
tee -o $out/check.txt check -mapped
select -assert-none t:\$mem* t:\$*latch* t:\$sr t:\$_DLATCH* t:sg13g2_dlh* t:sg13g2_dll*
check -assert -mapped

set stat_libs {}
foreach lib [concat [list $cell_lib] $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -q -o $out/stat.txt stat {*}$stat_libs
tee -q -o $out/stat.json stat -json {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
