# TRANSIENT ENGINE BRING-UP AT THE TOP LEVEL
TESTS += top_atr_directed
top_atr_directed.top := tb_top
top_atr_directed.f := dv/tb/tb_top.f
top_atr_directed.args := +test=atr_directed

# TRANSIENT ENGINE AGAINST ITS RULES, RANDOM STIMULUS
TESTS += atr_unit
atr_unit.top := tb_atr
atr_unit.f := dv/unit/atr/tb_atr.f
atr_unit.builds := default
