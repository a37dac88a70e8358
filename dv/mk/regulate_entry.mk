# REGULATE ENTRY, RESTART NEAR TARGET AND SETTLING AFTER MOVES
REGULATE_ENTRY_TESTS := move_settle restart_near_target start_into_short atr_regulate_entry
TESTS += $(addprefix top_,$(REGULATE_ENTRY_TESTS))
$(foreach t,$(REGULATE_ENTRY_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(REGULATE_ENTRY_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(REGULATE_ENTRY_TESTS),$(eval top_$(t).args := +test=$(t)))
top_atr_regulate_entry.builds := default
