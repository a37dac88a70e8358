# FALLING RAMPS AND SKIPPED PULSES ON OTHER PLANT DRAWS
# The tests that pause a falling ramp in regulate or skip a pulse in forced
# CCM, on draws 1 and 2 of the bench plant (+plant), in the builds of each.
# This file is read before some of the files that register these tests, so
# their arguments and builds are taken when the rules are made, not here.
FALL_DRAW_TESTS := vid_down_light atr_unload_tri atr_unload_low light_keep_exit \
  light_keep_event light_target_wait restart_near_target restart_loaded phm_drop_unload
TESTS += $(foreach t,$(FALL_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args = $$(top_$(t).args) +plant=$(d))))
$(foreach t,$(FALL_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds = $$(top_$(t).builds))))
