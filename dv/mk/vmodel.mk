# COMPENSATOR AGAINST THE REFERENCE MODEL
TESTS += comp_unit
comp_unit.top := tb_comp
comp_unit.f := dv/unit/comp/tb_comp.f

# FIXED POINT AGAINST FLOATING POINT
# The trace bench runs the bit-exact model alone, so one build is enough.
TESTS += comp_float
comp_float.top := tb_comp_trace
comp_float.f := dv/unit/comp/tb_comp_trace.f
comp_float.builds := default
comp_float.args := +trace=$$TEST_DIR/comp_trace.txt
comp_float.post := python3 dv/model/comp_float.py $$TEST_DIR/comp_trace.txt

# MODULATOR AND GATE AGAINST THE EDGE MODEL
TESTS += dpwm_unit
dpwm_unit.top := tb_dpwm
dpwm_unit.f := dv/unit/dpwm/tb_dpwm.f
