# TRANSIENT ENGINE AT THE TOP LEVEL
ATR_TESTS := atr_steps atr_both_rails atr_unload_tri atr_unload_low atr_bank_swap \
  atr_lost_sample atr_soft_start atr_short_force
TESTS += $(addprefix top_,$(ATR_TESTS))
$(foreach t,$(ATR_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(ATR_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(ATR_TESTS),$(eval top_$(t).args := +test=$(t)))
