# Output port: one owner per link VC from head to tail, credit conservation, open packets keep moving (unbounded)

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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_output -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_output.sv
prep -top klv_formal_output

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_output.sv
