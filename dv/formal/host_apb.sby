[options]
mode prove

[engines]
abc pdr

[script]
read_slang vgv_pkg.sv vgv_regs_pkg.sv vgv_host_apb.sv vgv_host_apb_formal.sv --top vgv_host_apb_formal
prep -top vgv_host_apb_formal

[files]
rtl/pkg/vgv_pkg.sv
rtl/pkg/vgv_regs_pkg.sv
rtl/host/vgv_host_apb.sv
dv/formal/vgv_host_apb_formal.sv
