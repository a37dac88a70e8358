# MODEL TESTS
TESTS += plant_model adc_model apb_bfm
plant_model.top := tb_plant
plant_model.f := dv/tb/tb_plant.f
plant_model.builds := default
adc_model.top := tb_adc
adc_model.f := dv/tb/tb_adc.f
adc_model.builds := default
apb_bfm.top := tb_apb
apb_bfm.f := dv/tb/tb_apb.f
apb_bfm.builds := default

# TOP-LEVEL TESTS
TOP_TESTS := closed_loop load_step vid lost_sample coincident bank_swap freq_change reset regs
TESTS += $(addprefix top_,$(TOP_TESTS))
$(foreach t,$(TOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(TOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(TOP_TESTS),$(eval top_$(t).args := +test=$(t)))

# CHARGED RESTART, FAST STOP AND STEP DOWN IN LIGHT LOAD, RANDOM SEEDS
STOP_TESTS := restart_charged stop_fast vid_down_light
TESTS += $(addprefix top_,$(STOP_TESTS))
$(foreach t,$(STOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(STOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(STOP_TESTS),$(eval top_$(t).args := +test=$(t)))
RANDOM_SEEDS := 1 2 3
TESTS += $(addprefix top_random_,$(RANDOM_SEEDS))
$(foreach s,$(RANDOM_SEEDS),$(eval top_random_$(s).top := tb_top))
$(foreach s,$(RANDOM_SEEDS),$(eval top_random_$(s).f := dv/tb/tb_top.f))
$(foreach s,$(RANDOM_SEEDS),$(eval top_random_$(s).args := +test=random +seed=$(s)))

# OTHER PLANT DRAWS
# The same tests on draws 1 and 2 of the bench plant (+plant), in the builds of each.
STOP_DRAW_TESTS := restart_charged random_1 random_2 random_3
TESTS += $(foreach t,$(STOP_DRAW_TESTS),top_$(t)_plant1 top_$(t)_plant2)
$(foreach t,$(STOP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).top := tb_top)))
$(foreach t,$(STOP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).f := dv/tb/tb_top.f)))
$(foreach t,$(STOP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).args := $(top_$(t).args) +plant=$(d))))
$(foreach t,$(STOP_DRAW_TESTS),$(foreach d,1 2,$(eval top_$(t)_plant$(d).builds := $(top_$(t).builds))))
