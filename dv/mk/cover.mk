# COVER POINTS NOT REACHED BY THE OTHER TESTS
COVER_TESTS := cover_drop_in_unload cover_softstart_stop cover_stop_fault \
  cover_commit_setup cover_accept_age cover_iadc_full
TESTS += $(addprefix top_,$(COVER_TESTS))
$(foreach t,$(COVER_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(COVER_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(COVER_TESTS),$(eval top_$(t).args := +test=$(t)))
