# COMPENSATOR SMOKE TEST
# Builds its own file list, so it runs before and after the unit files join rtl/vgv.f.
COMP_SMOKE_FILES := rtl/pkg/vgv_pkg.sv rtl/if/vgv_sample_if.sv rtl/if/vgv_ontime_if.sv \
  rtl/if/vgv_table_if.sv rtl/if/vgv_atr_if.sv rtl/if/vgv_preload_if.sv rtl/if/vgv_cfg_if.sv \
  rtl/if/vgv_stat_if.sv rtl/if/vgv_rail_if.sv \
  rtl/comp/vgv_comp_pkg.sv rtl/comp/vgv_comp_lane.sv rtl/comp/vgv_comp_period.sv \
  rtl/comp/vgv_comp_rail.sv rtl/comp/vgv_comp_fast.sv rtl/comp/vgv_comp.sv \
  dv/check/vgv_comp_checker.sv dv/check/vgv_comp_rail_checker.sv dv/tb/tb_comp_smoke.sv

TESTS += comp_smoke
comp_smoke.top := cmd
comp_smoke.builds := default
comp_smoke.f := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O1 -Irtl $(COMP_SMOKE_FILES) \
  --top-module tb_comp_smoke -Mdir \$$TEST_DIR/obj -o sim -CFLAGS -O1 && \
  \$$TEST_DIR/obj/sim +verilator+rand+reset+2 +verilator+seed+1
