# Subswitch allocator: one owner per column VC from head to tail, column buffer credits (unbounded)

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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_subswitch -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_subswitch.sv
prep -top klv_formal_subswitch

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_subswitch.sv
