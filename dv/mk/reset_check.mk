# RESETS OF ONE CYCLE
TESTS += top_reset_one_cycle
top_reset_one_cycle.top := tb_top
top_reset_one_cycle.f := dv/tb/tb_top.f
top_reset_one_cycle.args := +test=reset_one_cycle
