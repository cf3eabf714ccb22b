# VC buffer: no loss, duplication or reordering of two tracked flits (unbounded)

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_vc_buffer klv_ram_1r1w.sv klv_vc_buffer.sv klv_formal_reset.sv klv_formal_vc_buffer.sv
prep -top klv_formal_vc_buffer

[files]
klv_formal_reset.sv
../rtl/klv_ram_1r1w.sv
../rtl/klv_vc_buffer.sv
klv_formal_vc_buffer.sv
