# PROTECTION AT START AND AFTER A HICCUP RESTART
PROT_START_TESTS := prot_start_vin prot_start_tocp
TESTS += $(addprefix top_,$(PROT_START_TESTS))
$(foreach t,$(PROT_START_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PROT_START_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PROT_START_TESTS),$(eval top_$(t).args := +test=$(t)))
