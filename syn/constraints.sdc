# CLOCK
# 320 MHz in picoseconds, the ASAP7 time unit
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# PORT GROUPS
# A unit laid out alone has two kinds of port. Flat ports are pins of vgv_top,
# and interface ports (named interface.signal) run to a neighbour unit.
set inputs   [delete_from_list [all_inputs] [get_ports clk]]
set outputs  [all_outputs]
set pin_in   {}
set unit_in  {}
set pin_out  {}
set unit_out {}
foreach port [lmap p $inputs {get_full_name $p}] {
  if {[string first . $port] < 0} { lappend pin_in $port } else { lappend unit_in $port }
}
foreach port [lmap p $outputs {get_full_name $p}] {
  if {[string first . $port] < 0} { lappend pin_out $port } else { lappend unit_out $port }
}

# Top pins may feed one small adder before their first flop, and outputs leave from flops.
if {[llength $pin_in]} {
  set_input_delay -max [expr {$clk_period * 0.30}] -clock clk [get_ports $pin_in]
  set_input_delay -min 0 -clock clk [get_ports $pin_in]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $pin_in]
}
if {[llength $pin_out]} {
  set_output_delay -max [expr {$clk_period * 0.30}] -clock clk [get_ports $pin_out]
  set_output_delay -min 0 -clock clk [get_ports $pin_out]
  set_load 4 [get_ports $pin_out]
}

# Between units each side of the boundary gets half the cycle, whichever holds the logic.
if {[llength $unit_in]} {
  set_input_delay -max [expr {$clk_period * 0.50}] -clock clk [get_ports $unit_in]
  set_input_delay -min 0 -clock clk [get_ports $unit_in]
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $unit_in]
}
if {[llength $unit_out]} {
  set_output_delay -max [expr {$clk_period * 0.50}] -clock clk [get_ports $unit_out]
  set_output_delay -min 0 -clock clk [get_ports $unit_out]
  set_load 4 [get_ports $unit_out]
}

# EXCEPTIONS
# The stage-fault, I2C and fast-VID pins are asynchronous and enter through two-flop synchronizers.
set async_pins [get_ports -quiet {stage_fault* scl sda_in fvid_clk fvid_data_in}]
if {[llength $async_pins]} {
  set_false_path -from $async_pins
}
