# PROTECTION DIRECTED TOP-LEVEL TESTS
PROT_DIRECTED_TESTS := prot_stage_cut prot_cbc_latch prot_hiccup prot_retry_lower prot_global
TESTS += $(addprefix top_,$(PROT_DIRECTED_TESTS))
$(foreach t,$(PROT_DIRECTED_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(PROT_DIRECTED_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(PROT_DIRECTED_TESTS),$(eval top_$(t).args := +test=$(t)))
