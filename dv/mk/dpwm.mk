# MODULATOR AND GATE SMOKE TEST
# Builds its own file list, so it runs before and after the unit files join rtl/vgv.f.
DPWM_SMOKE_FILES := rtl/pkg/vgv_pkg.sv rtl/if/vgv_ontime_if.sv rtl/if/vgv_table_if.sv \
  rtl/if/vgv_trim_if.sv rtl/if/vgv_atr_if.sv rtl/if/vgv_pwm_if.sv rtl/if/vgv_cfg_if.sv \
  rtl/if/vgv_stat_if.sv rtl/if/vgv_rail_if.sv rtl/if/vgv_safe_if.sv \
  rtl/dpwm/vgv_dpwm_counter.sv rtl/dpwm/vgv_dpwm_phase.sv rtl/dpwm/vgv_dpwm.sv \
  rtl/gate/vgv_gate_phase.sv rtl/gate/vgv_gate.sv \
  dv/check/vgv_dpwm_checker.sv dv/check/vgv_gate_checker.sv dv/tb/tb_dpwm_smoke.sv

TESTS += dpwm_smoke
dpwm_smoke.top := cmd
dpwm_smoke.builds := default
dpwm_smoke.f := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O1 -Irtl $(DPWM_SMOKE_FILES) \
  --top-module tb_dpwm_smoke -Mdir \$$TEST_DIR/obj -o sim -CFLAGS -O1 > \$$TEST_DIR/build.log && \
  \$$TEST_DIR/obj/sim +verilator+rand+reset+2 +verilator+seed+1
