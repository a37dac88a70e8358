dv/unit/host/host_ref_pkg.sv
dv/unit/host/tb_host.sv
