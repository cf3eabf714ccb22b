# VC buffer: no loss, duplication or reordering of two tracked flits (unbounded)

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_vc_buffer klv_ram_1r1w.sv klv_vc_buffer.sv klv_formal_vc_buffer.sv
prep -top klv_formal_vc_buffer

[files]
../rtl/klv_ram_1r1w.sv
../rtl/klv_vc_buffer.sv
klv_formal_vc_buffer.sv
