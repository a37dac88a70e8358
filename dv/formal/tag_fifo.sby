[options]
mode prove

[engines]
abc pdr

[script]
read_slang vgv_afe_tag_fifo.sv vgv_afe_tag_fifo_formal.sv --top vgv_afe_tag_fifo_formal
prep -top vgv_afe_tag_fifo_formal

[files]
rtl/afe/vgv_afe_tag_fifo.sv
dv/formal/vgv_afe_tag_fifo_formal.sv
