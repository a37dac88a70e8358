[gold]
read_slang GOLD/rtl/pkg/vgv_pkg.sv GOLD/rtl/common/vgv_mem_1r1w.sv GOLD/rtl/afe/vgv_afe_tag_fifo.sv GOLD/rtl/afe/vgv_afe_iadc.sv --top vgv_afe_iadc
prep -top vgv_afe_iadc
flatten
memory_map
opt -full

[gate]
read_slang GATE/rtl/pkg/vgv_pkg.sv GATE/rtl/common/vgv_mem_1r1w.sv GATE/rtl/afe/vgv_afe_tag_fifo.sv GATE/rtl/afe/vgv_afe_iadc.sv --top vgv_afe_iadc
prep -top vgv_afe_iadc
flatten
memory_map
opt -full

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
