# ROUTED DESIGN AND PARASITICS
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/6_corners.rpt
set out [open $report w]

# SLACK PER CORNER
# The finish report of the flow gives the worst slack over all corners
# together, so each corner is timed here alone.
foreach corner $::env(CORNERS) {
  puts $out [format "%s setup %.2f" $corner [worst_slack -corner $corner -max]]
  puts $out [format "%s hold %.2f" $corner [worst_slack -corner $corner -min]]
}

# ROUTING
# Every signal net with two or more pins needs a wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
# ASYNCHRONOUS PINS
# Each pin that enters a synchronizer has its own delay bound in the SDC.
set async_pins [get_ports -quiet {stage_fault* scl sda_in fvid_clk fvid_data_in}]
puts $out "async pins [llength $async_pins]"
if {[llength $async_pins]} {
  foreach corner $::env(CORNERS) {
    foreach {kind delay} {setup max hold min} {
      set paths [find_timing_paths -from $async_pins -path_delay $delay -corner $corner]
      if {[llength $paths] == 0} {
        puts $out "$corner async $kind none"
      } else {
        puts $out [format "%s async %s %.2f" $corner $kind [get_property [lindex $paths 0] slack]]
      }
    }
  }
}

puts $out "unrouted nets $unrouted"
puts $out "routed [expr {[[ord::get_db_block] designIsRouted 0] ? "yes" : "no"}]"
close $out

# WORST PATHS PER CORNER
set paths $::env(REPORTS_DIR)/6_corners_paths.rpt
file delete -force $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -fields {slew cap fanout} \
      -format full_clock_expanded >> $paths
    if {[llength $async_pins]} {
      report_checks -corner $corner -path_delay $delay -from $async_pins -fields {slew cap fanout} \
        -format full_clock_expanded >> $paths
    }
  }
}
