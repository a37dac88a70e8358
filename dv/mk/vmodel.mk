# COMPENSATOR AGAINST THE REFERENCE MODEL
TESTS += comp_unit
comp_unit.top := tb_comp
comp_unit.f := dv/unit/comp/tb_comp.f

# FIXED POINT AGAINST FLOATING POINT
# The trace bench runs the bit-exact model alone, so one build is enough.
TESTS += comp_float
comp_float.top := cmd
comp_float.builds := default
comp_float.f := verilator --binary -Wno-fatal -Wno-lint -Wno-style -O1 \
  -Irtl -Idv rtl/pkg/vgv_pkg.sv dv/model/vgv_model_pkg.sv dv/unit/comp/tb_comp_trace.sv \
  --top-module tb_comp_trace -Mdir \$$TEST_DIR/obj -o sim -CFLAGS -O1 && \
  \$$TEST_DIR/obj/sim +trace=\$$TEST_DIR/comp_trace.txt && \
  python3 dv/model/comp_float.py \$$TEST_DIR/comp_trace.txt

# MODULATOR AND GATE AGAINST THE EDGE MODEL
TESTS += dpwm_unit
dpwm_unit.top := tb_dpwm
dpwm_unit.f := dv/unit/dpwm/tb_dpwm.f
