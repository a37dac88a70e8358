# RESTART NEAR LIGHT LOAD AND KEEP PRELOADS IN TRANSIENT EVENTS
LIGHT_TESTS := light_restart light_keep_event
TESTS += $(addprefix top_,$(LIGHT_TESTS))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).args := +test=$(t)))
top_light_restart.builds := default
top_light_keep_event.builds := default

# OTHER PLANT DRAWS
# The same tests on draws 1 and 2 of the bench plant (+plant), in the builds of each.
LIGHT_DRAW_TESTS := light_restart
TESTS += $(foreach t,$(LIGHT_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := $(top_$(t).args) +plant=$(d))))
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds := $(top_$(t).builds))))
