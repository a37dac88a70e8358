# MODULATOR AND GATE SMOKE TEST
TESTS += dpwm_smoke
dpwm_smoke.top := tb_dpwm_smoke
dpwm_smoke.f := dv/tb/tb_dpwm_smoke.f
dpwm_smoke.builds := default
