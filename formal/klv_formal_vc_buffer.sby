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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_vc_buffer -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_vc_buffer.sv
prep -top klv_formal_vc_buffer

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_vc_buffer.sv
