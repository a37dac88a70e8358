current_design vgv_top

# 320 MHz, ASAP7 time unit is the picosecond
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Port budgets: inputs feed at most one small adder, outputs leave from flops
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr $clk_period * 0.30] -clock clk $inputs
set_input_delay -min 0 -clock clk $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The stage-fault, I2C and fast-VID pins enter through two-flop synchronizers
set_false_path -from [get_ports {stage_fault* scl sda_in fvid_clk fvid_data_in}]
