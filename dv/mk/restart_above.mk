# RESTART ABOVE THE BOOT TARGET AFTER A HICCUP
RESTART_ABOVE_TESTS := restart_above restart_above_loaded
TESTS += $(addprefix top_,$(RESTART_ABOVE_TESTS))
$(foreach t,$(RESTART_ABOVE_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(RESTART_ABOVE_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(RESTART_ABOVE_TESTS),$(eval top_$(t).args := +test=$(t)))

# OTHER PLANT DRAWS
# The restarts and the start above the boot target on draws 1 and 2 of the
# bench plant (+plant), in both builds.
ABOVE_DRAW_TESTS := restart_above restart_above_loaded start_above_boot
TESTS += $(foreach t,$(ABOVE_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(ABOVE_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(ABOVE_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(ABOVE_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := +test=$(t) +plant=$(d))))
