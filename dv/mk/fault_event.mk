# TRANSIENT, PHASE-MANAGER AND PROTECTION CASES FROM THE SPECIFICATION
FAULT_EVENT_TESTS := atr_stale_pins prot_atr_event prot_log_overflow ovp_high_side_short afe_late \
  prot_fault_each bal_hold_drop
TESTS += $(addprefix top_,$(FAULT_EVENT_TESTS))
$(foreach t,$(FAULT_EVENT_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(FAULT_EVENT_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(FAULT_EVENT_TESTS),$(eval top_$(t).args := +test=$(t)))
top_ovp_high_side_short.builds := default

# The build without the engine holds no cell or net of u_atr; the default
# build is checked too, so that the name pattern cannot miss.
TESTS += atr_absent_logic
atr_absent_logic.top := cmd
atr_absent_logic.builds := default
ATR_ELAB = yosys -q -p "read_slang -f rtl/vgv.f --top vgv_top $(1); hierarchy -top vgv_top; \
  proc; opt_clean; $(2)"
atr_absent_logic.f := $(call ATR_ELAB,,select -assert-min 1 w:*u_atr.*) && \
  $(call ATR_ELAB,-G ATR_EN=0,select -assert-none w:*u_atr.* c:*u_atr.* m:*u_atr.*) && \
  echo TEST PASSED
