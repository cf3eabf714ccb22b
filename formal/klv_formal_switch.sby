# Switch slice: tracked flit, column VC owners, row and column buffer credits (bounded, depth 12)

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_switch -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_switch.sv
prep -top klv_formal_switch

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_switch.sv
