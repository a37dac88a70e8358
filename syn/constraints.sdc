# CLOCK
# 320 MHz in picoseconds, the ASAP7 time unit
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

set_clock_uncertainty -setup 100 [get_clocks clk]
# Jitter does not apply between launch and capture on one edge, so hold keeps only a skew margin.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays count from the clock arrival at one of our own flops, because the flops
# of the neighbour sit on a tree balanced with ours at the top level. Before clock-tree
# synthesis the arrival is ideal.
set ref_pin [lindex [all_registers -clock_pins] 0]

# PORT GROUPS
# A unit laid out alone has three kinds of port. Flat ports are pins of vgv_top.
# Interface ports (named interface.signal) run to a neighbour unit, straight from
# a flop on the sending side except for the signals listed here, which the sender
# forms in logic from its flops.
set logic_signals {
  rail.hold rail_if.hold
  pwm.mid_on pwm_if.mid_on pwm.active pwm_if.active
  safe.safe safe_if.safe safe.safe_low safe_if.safe_low safe.shutdown safe_if.shutdown
  tbl.ack table_if.ack ontime.apply ontime_if.apply
  stat.log_head stat.log_count
}
proc vgv_from_logic {port patterns} {
  set name [regsub {\[.*$} $port {}]
  foreach pattern $patterns {
    if {[string match $pattern $name]} { return 1 }
  }
  return 0
}

set pin_in   {}
set flop_in  {}
set logic_in {}
foreach port [get_ports -quiet [lmap p [all_inputs] {get_full_name $p}]] {
  set name [get_full_name $port]
  if {$name eq "clk"} { continue }
  if {[string first . $name] < 0} {
    lappend pin_in $name
  } elseif {[vgv_from_logic $name $logic_signals]} {
    lappend logic_in $name
  } else {
    lappend flop_in $name
  }
}
set pin_out   {}
set flop_out  {}
set logic_out {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string first . $name] < 0} {
    lappend pin_out $name
  } elseif {[vgv_from_logic $name $logic_signals]} {
    lappend logic_out $name
  } else {
    lappend flop_out $name
  }
}

# Top pins may feed one small adder before their first flop, and outputs leave from flops.
if {[llength $pin_in]} {
  set_input_delay -max [expr {$clk_period * 0.30}] -clock clk -reference_pin $ref_pin [get_ports $pin_in]
  set_input_delay -min 0 -clock clk -reference_pin $ref_pin [get_ports $pin_in]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $pin_in]
}
if {[llength $pin_out]} {
  set_output_delay -max [expr {$clk_period * 0.30}] -clock clk -reference_pin $ref_pin [get_ports $pin_out]
  set_output_delay -min 0 -clock clk -reference_pin $ref_pin [get_ports $pin_out]
  set_load 4 [get_ports $pin_out]
}

# A signal sent from a flop arrives after clock-to-output, buffering and the wire
# between units, so the receiver keeps 75% of the cycle.
if {[llength $flop_in]} {
  set_input_delay -max [expr {$clk_period * 0.25}] -clock clk -reference_pin $ref_pin [get_ports $flop_in]
  set_input_delay -min 0 -clock clk -reference_pin $ref_pin [get_ports $flop_in]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $flop_in]
}
if {[llength $flop_out]} {
  set_output_delay -max [expr {$clk_period * 0.75}] -clock clk -reference_pin $ref_pin [get_ports $flop_out]
  set_output_delay -min 0 -clock clk -reference_pin $ref_pin [get_ports $flop_out]
  set_load 4 [get_ports $flop_out]
}

# A signal formed in logic on both sides gives each side half of the cycle.
if {[llength $logic_in]} {
  set_input_delay -max [expr {$clk_period * 0.50}] -clock clk -reference_pin $ref_pin [get_ports $logic_in]
  set_input_delay -min 0 -clock clk -reference_pin $ref_pin [get_ports $logic_in]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $logic_in]
}
if {[llength $logic_out]} {
  set_output_delay -max [expr {$clk_period * 0.50}] -clock clk -reference_pin $ref_pin [get_ports $logic_out]
  set_output_delay -min 0 -clock clk -reference_pin $ref_pin [get_ports $logic_out]
  set_load 4 [get_ports $logic_out]
}

# EXCEPTIONS
# The stage-fault, I2C and fast-VID pins are asynchronous and enter through two-flop
# synchronizers. In place of a clocked check, each pin must reach the data input of
# its first synchronizer flop within a quarter of the cycle at every corner, which bounds
# the skew between fvid_clk and fvid_data_in and the delay of a stage flag to its first
# sampling edge.
set async_pins [get_ports -quiet {stage_fault* scl sda_in fvid_clk fvid_data_in}]
if {[llength $async_pins]} {
  set_input_delay 0 -clock clk -reference_pin $ref_pin $async_pins
  set_max_delay -ignore_clock_latency -from $async_pins [expr {$clk_period * 0.25}]
  set_min_delay -ignore_clock_latency -from $async_pins 0
}
