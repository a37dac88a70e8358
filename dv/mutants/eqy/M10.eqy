[gold]
read_slang GOLD/rtl/pkg/vgv_pkg.sv GOLD/rtl/phm/vgv_phm_table.sv --top vgv_phm_table
prep -top vgv_phm_table
flatten
memory_map
opt -full

[gate]
read_slang GATE/rtl/pkg/vgv_pkg.sv GATE/rtl/phm/vgv_phm_table.sv --top vgv_phm_table
prep -top vgv_phm_table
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
