# PHASE TABLES WHOSE INPUTS CHANGE WHILE A TABLE IS ON OFFER
PHM_CHECK_TESTS := phm_offer_members phm_offer_moved light_entry_nmax
TESTS += $(addprefix top_,$(PHM_CHECK_TESTS))
$(foreach t,$(PHM_CHECK_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PHM_CHECK_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PHM_CHECK_TESTS),$(eval top_$(t).args := +test=$(t)))
top_light_entry_nmax.builds := default
top_phm_offer_moved.builds := default
