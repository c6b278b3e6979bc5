yosys -import

set top $::env(BGL_TOP)
set out $::env(BGL_OUT)
set cell_libs $::env(BGL_CELL_LIBS)
set macro_libs $::env(BGL_MACRO_LIBS)
set seq_lib $::env(BGL_SEQ_LIB)
set period $::env(BGL_PERIOD)
set sources [split [string trim [read [open $::env(BGL_SOURCES)]]] "\n"]
set max_memory_bits 4096

# same cells as the flow leaves out
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set liberty_args {}
foreach lib $cell_libs {
  lappend liberty_args -liberty $lib
}

# READ
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}
set slang_args [list -D BGL_ASAP7_MACROS -D SYNTHESIS --ignore-assertions --top $top]
foreach param $::env(BGL_PARAMS) {
  lappend slang_args -G $param
}
read_slang {*}$slang_args {*}$sources

# read_slang keeps initial values, which the layout flow drops with no warning
setattr -unset init
hierarchy -check -top $top

# COARSE
set extra_map [list -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v]
synth -top $top -flatten -noabc -run :fine {*}$extra_map

# LATCHES AND MEMORIES
# The layout flow refuses any memory over 4096 bits, tables included.
set report [open $out/inference.rpt w]
set latches [tee -q -s result.string select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr]
puts $report "latches [llength $latches]"
foreach latch $latches {
  puts $report "  latch $latch"
}
set large_memories 0
foreach memory [tee -q -s result.string select -list t:\$mem_v2] {
  lassign [split $memory /] module cell
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set bits [expr {$width * $size}]
  set kind [expr {[rtlil::get_param -uint $module $cell WR_PORTS] ? "ram" : "rom"}]
  set source [rtlil::get_attr -string $module $cell src]
  set line "  $kind $cell ($source) $size x $width = $bits bits"
  if {$bits > $max_memory_bits} {
    incr large_memories
    append line " (over $max_memory_bits)"
  }
  puts $report $line
}
puts $report "large_memories $large_memories"
close $report

# FINE
synth -top $top -flatten -noabc -run fine:check {*}$extra_map
opt -purge

# CELL MAPPING
yosys rename -wire
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero

set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -D $period -constr $out/abc.constr {*}$liberty_args {*}$dont_use

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# REPORTS AND NETLIST
tee -o $out/check.rpt check -mapped
tee -o $out/stat.rpt stat {*}$liberty_args {*}[concat {*}[lmap lib $macro_libs {list -liberty $lib}]]
write_verilog -noexpr -nohex -nodec $out/$top.v
