current_design vgv_top

# CLOCK
# 320 MHz in picoseconds, the ASAP7 time unit
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# PORTS
# Inputs may feed one small adder before their first flop, and outputs leave from flops.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock clk $inputs
set_input_delay -min 0 -clock clk $inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# EXCEPTIONS
# The stage-fault, I2C and fast-VID pins are asynchronous and enter through two-flop synchronizers.
set_false_path -from [get_ports {stage_fault* scl sda_in fvid_clk fvid_data_in}]
