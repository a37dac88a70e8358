# LIGHT-LOAD ENTRY AFTER SOFT START
# The reduced build has no light load, so the entry cannot happen there.
LIGHT_ENTRY_TESTS := light_entry_0a light_entry_2a light_entry_10a
TESTS += $(addprefix top_,$(LIGHT_ENTRY_TESTS))
$(foreach t,$(LIGHT_ENTRY_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(LIGHT_ENTRY_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(LIGHT_ENTRY_TESTS),$(eval top_$(t).args := +test=$(t)))
$(foreach t,$(LIGHT_ENTRY_TESTS),$(eval top_$(t).builds := default))
