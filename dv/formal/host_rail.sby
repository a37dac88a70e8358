[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang vgv_pkg.sv vgv_regs_pkg.sv vgv_host_rail.sv vgv_host_rail_formal.sv --top vgv_host_rail_formal
prep -top vgv_host_rail_formal

[files]
rtl/pkg/vgv_pkg.sv
rtl/pkg/vgv_regs_pkg.sv
rtl/host/vgv_host_rail.sv
dv/formal/vgv_host_rail_formal.sv
