# COMPENSATOR SMOKE TEST
TESTS += comp_smoke
comp_smoke.top := tb_comp_smoke
comp_smoke.f := dv/tb/tb_comp_smoke.f
comp_smoke.builds := default
