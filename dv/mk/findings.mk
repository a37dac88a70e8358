# OPEN FINDINGS OF THE DESIGN REVIEW
FINDINGS_TESTS := findings_hold_step findings_near_target findings_cut_short findings_atr_regulate
TESTS += $(addprefix top_,$(FINDINGS_TESTS))
$(foreach t,$(FINDINGS_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(FINDINGS_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(FINDINGS_TESTS),$(eval top_$(t).args := +test=$(t)))
top_findings_atr_regulate.builds := default
