# HOST SERIAL PORTS AT THE TOP LEVEL
HOST_TOP_TESTS := host_i2c host_fvid host_reset
TESTS += $(addprefix top_,$(HOST_TOP_TESTS))
$(foreach t,$(HOST_TOP_TESTS),$(eval top_$(t).top := tb_top))
$(foreach t,$(HOST_TOP_TESTS),$(eval top_$(t).f := dv/tb/tb_top.f))
$(foreach t,$(HOST_TOP_TESTS),$(eval top_$(t).args := +test=$(t)))
