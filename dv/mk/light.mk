# RESTART NEAR LIGHT LOAD AND KEEP PRELOADS IN TRANSIENT EVENTS
LIGHT_TESTS := light_restart light_keep_event
TESTS += $(addprefix top_,$(LIGHT_TESTS))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_TESTS),$(eval top_$(t).args := +test=$(t)))
top_light_restart.builds := default
top_light_keep_event.builds := default

# The light-load restart on two other draws of the bench plant (simulator
# seeds 2 and 3), which miss the final window (known failures)
LIGHT_RESTART_SEEDS := 2 3
TESTS += $(addprefix top_light_restart_seed,$(LIGHT_RESTART_SEEDS))
$(foreach s,$(LIGHT_RESTART_SEEDS),$(eval top_light_restart_seed$(s).top := tb_top))
$(foreach s,$(LIGHT_RESTART_SEEDS),$(eval top_light_restart_seed$(s).f := dv/tb/tb_top.f))
$(foreach s,$(LIGHT_RESTART_SEEDS),$(eval top_light_restart_seed$(s).args := +test=light_restart +verilator+seed+$(s)))
$(foreach s,$(LIGHT_RESTART_SEEDS),$(eval top_light_restart_seed$(s).builds := default))

# OTHER PLANT DRAWS
# The same tests on draws 1 and 2 of the bench plant (+plant), in the builds of each.
LIGHT_DRAW_TESTS := light_restart
TESTS += $(foreach t,$(LIGHT_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := $(top_$(t).args) +plant=$(d))))
$(foreach t,$(LIGHT_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds := $(top_$(t).builds))))
