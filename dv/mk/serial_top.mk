# SERIAL-PORT RECOVERY AT THE TOP LEVEL
SERIAL_TOP_TESTS := host_i2c_timeout host_fvid_filter
TESTS += $(addprefix top_,$(SERIAL_TOP_TESTS))
$(foreach t,$(SERIAL_TOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(SERIAL_TOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(SERIAL_TOP_TESTS),$(eval top_$(t).args := +test=$(t)))
