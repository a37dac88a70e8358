[options]
mode prove

[engines]
abc pdr

[script]
read_slang vgv_pkg.sv vgv_dpwm_phase.sv vgv_dpwm_phase_formal.sv --top vgv_dpwm_phase_formal
prep -top vgv_dpwm_phase_formal

[files]
rtl/pkg/vgv_pkg.sv
rtl/dpwm/vgv_dpwm_phase.sv
dv/formal/vgv_dpwm_phase_formal.sv
