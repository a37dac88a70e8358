# SERIAL-PORT RECOVERY AT THE TOP LEVEL
SERIAL_TOP_TESTS := host_i2c_timeout host_fvid_filter host_tlm_cfg
TESTS += $(addprefix top_,$(SERIAL_TOP_TESTS))
$(foreach t,$(SERIAL_TOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(SERIAL_TOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(SERIAL_TOP_TESTS),$(eval top_$(t).args := +test=$(t)))

# RANDOM TRAFFIC ON THE HOST PORTS
# The reduced build has no I2C target, so this test runs in the default build only.
TESTS += top_host_serial_random
top_host_serial_random.top := tb_top
top_host_serial_random.f := dv/tb/tb_top.f
top_host_serial_random.args := +test=host_serial_random +seed=1
top_host_serial_random.builds := default
