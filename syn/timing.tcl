# LIBRARIES AND NETLIST
suppress_msg 1212
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design vgv_top
read_sdc $::env(SDC_FILE)

# SETUP AT THE SLOW CORNER
set report $::env(REPORT_DIR)/timing_wc.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} > $report
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 \
  -format end >> $report
check_setup -verbose >> $report

# ASYNCHRONOUS PINS
set async_pins [get_ports -quiet {stage_fault* scl sda_in fvid_clk fvid_data_in}]
report_checks -path_delay max -from $async_pins -group_path_count 5 >> $report
set async_paths [find_timing_paths -from $async_pins -path_delay max]
if {[llength $async_paths] == 0} {
  puts "no path from the asynchronous pins, see $report"
  exit 1
}
puts [format "asynchronous pins: worst slack %.2f" [get_property [lindex $async_paths 0] slack]]

report_worst_slack -max
report_tns

# Hold is left to the layout flow, because the clock is ideal here.
if {[worst_slack -max] < 0} {
  puts "setup violated, see $report"
  exit 1
}
