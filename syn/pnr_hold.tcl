# Hold repair pads every registered input by the clock tree's insertion delay,
# because the SDC gives the inputs a minimum delay of 0. The acquisition
# controller has over 500 such inputs, more buffers than the default limit of
# 20 % of the cells, so the limit is raised for the repairs after clock-tree
# synthesis and global routing.
rename repair_timing_helper bgl_repair_timing_helper
proc repair_timing_helper {args} {
  bgl_repair_timing_helper {*}$args -max_buffer_percent 60
}
