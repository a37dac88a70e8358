# TELEMETRY TESTS
TLM_TESTS := tlm_average tlm_peak tlm_energy
TESTS += $(addprefix top_,$(TLM_TESTS))
$(foreach t,$(TLM_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(TLM_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(TLM_TESTS),$(eval top_$(t).args := +test=$(t)))

# ENERGY COUNT THROUGH SATURATION
TESTS += tlm_energy_unit
tlm_energy_unit.top := tb_tlm_energy
tlm_energy_unit.f := dv/unit/tlm/tb_tlm_energy.f
tlm_energy_unit.builds := default

# WINDOW AVERAGES AT FULL SCALE
TESTS += tlm_avg_unit
tlm_avg_unit.top := tb_tlm_avg
tlm_avg_unit.f := dv/unit/tlm/tb_tlm_avg.f
tlm_avg_unit.builds := default
