# Output port with the link dropping at will: one owner per link VC from head to tail (unbounded)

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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_output -G LINK_TOGGLE=1 -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_output.sv
prep -top klv_formal_output

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_output.sv
