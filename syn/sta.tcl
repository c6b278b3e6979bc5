set top $::env(BGL_TOP)
set out $::env(BGL_OUT)

# the cell libraries go first, so that reports are in ps
foreach lib [concat $::env(BGL_CELL_LIBS) $::env(BGL_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(BGL_SDC)

# Recovery and removal are left to the layout flow, which builds the reset tree.
set sta_recovery_removal_checks_enabled 0

# PATH GROUPS
group_path -name in2reg -from [all_inputs] -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]

# REPORTS
check_setup -verbose
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout input_pin net src_attr} -digits 1 > $out/paths.rpt
report_checks -path_delay max -group_path_count 50 -format end -digits 1 > $out/endpoints.rpt
report_wns -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1

# SUMMARY
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] 0]
set summary [open $out/summary.txt w]
puts $summary "slack [format %.1f [get_property $worst slack]]"
puts $summary "startpoint [get_full_name [get_property $worst startpoint]]"
puts $summary "endpoint [get_full_name [get_property $worst endpoint]]"
close $summary
