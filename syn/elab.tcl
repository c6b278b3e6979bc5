# Elaborate the top level and check for latches, loops and driver faults.
yosys -import

set sources [split [string trim [read [open $::env(BGL_SOURCES)]]] "\n"]
read_slang --top bgl_bdm -G NUM_PATHS=$::env(NUM_PATHS) {*}$sources

hierarchy -check -top bgl_bdm
proc
flatten
opt_clean

# every latch is unintended in this design
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# undriven and multiply driven nets, combinational loops
check -assert
