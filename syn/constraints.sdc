# CLOCK (ASAP7 units are ps and fF)
set clock_period 2500
set io_fraction 0.2

create_clock -name clk -period $clock_period [get_ports clk_i]

# DATA PORTS
# Every unit registers its outputs, and its inputs come from the registered
# outputs of its neighbour, so a fifth of the period is left on each side.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -clock clk -max [expr {$io_fraction * $clock_period}] $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max [expr {$io_fraction * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# RESET
# The reset net has no buffer tree before placement, so only data pins are
# timed here. The release is synchronized by bgl_reset_sync at the top level.
set_false_path -from [get_ports rst_ni]
