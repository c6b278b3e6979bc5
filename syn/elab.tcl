# Elaborate the top level and check for latches, loops and driver faults.
set sources [split [string trim [read [open $::env(BGL_SOURCES)]]] "\n"]
yosys read_slang --top bgl_bdm -G NUM_PATHS=$::env(NUM_PATHS) {*}$sources

yosys hierarchy -check -top bgl_bdm
yosys proc
yosys flatten
yosys opt_clean

# every latch is unintended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven and multiply driven nets, combinational loops
yosys check -assert
