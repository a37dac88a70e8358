# MODULATOR AND GATE SMOKE TEST
TESTS += dpwm_smoke
dpwm_smoke.top := tb_dpwm_smoke
dpwm_smoke.f := dv/tb/tb_dpwm_smoke.f
dpwm_smoke.builds := default

# MODULATOR CORNER CASES
TESTS += dpwm_corners
dpwm_corners.top := tb_dpwm_corners
dpwm_corners.f := dv/unit/dpwm/tb_dpwm_corners.f

# DEAD TIME, MIN ON AND MIN OFF AT THE PINS
TESTS += dpwm_dead
dpwm_dead.top := tb_dpwm_dead
dpwm_dead.f := dv/unit/dpwm/tb_dpwm_dead.f
