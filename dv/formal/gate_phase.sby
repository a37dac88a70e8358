[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang vgv_pkg.sv vgv_gate_phase.sv vgv_gate_phase_formal.sv --top vgv_gate_phase_formal
prep -top vgv_gate_phase_formal

[files]
rtl/pkg/vgv_pkg.sv
rtl/gate/vgv_gate_phase.sv
dv/formal/vgv_gate_phase_formal.sv
