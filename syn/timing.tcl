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

report_worst_slack -max
report_tns

# Hold is left to the layout flow, because the clock is ideal here.
if {[worst_slack -max] < 0} {
  puts "setup violated, see $report"
  exit 1
}
