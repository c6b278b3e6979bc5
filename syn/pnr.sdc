# CLOCK (ASAP7 units are ps and fF)
set clock_period 2500
set io_fraction 0.2

create_clock -name clk -period $clock_period [get_ports clk_i]

# PORTS
# Every port but the clock has its own minimum and maximum delay, the reset
# included. A unit's inputs come from registered outputs of its neighbour and
# the reset from the synchronizer flop of bgl_reset_sync, so a fifth of the
# period is left on each side for that flop and the wire. The minimum input
# delay is 0, because the block's own ports are driven by the integrator, who
# is given no input hold requirement, and hold repair pads the inputs.
set input_min_delay 0
set timed_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max [expr {$io_fraction * $clock_period}] $timed_inputs
set_input_delay -clock clk -min $input_min_delay $timed_inputs
set_output_delay -clock clk -max [expr {$io_fraction * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load 3.898 [all_outputs]

# RESET
# No false path on rst_ni. After the flow has buffered the reset net, its
# release is checked by recovery and removal at both corners.
