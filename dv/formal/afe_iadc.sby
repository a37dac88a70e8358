[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang vgv_pkg.sv vgv_afe_tag_fifo.sv vgv_afe_iadc.sv vgv_afe_iadc_formal.sv --top vgv_afe_iadc_formal
prep -top vgv_afe_iadc_formal

[files]
rtl/pkg/vgv_pkg.sv
rtl/afe/vgv_afe_tag_fifo.sv
rtl/afe/vgv_afe_iadc.sv
dv/formal/vgv_afe_iadc_formal.sv
