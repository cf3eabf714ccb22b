# Input front: every flit written or counted as dropped, credits, allotment and reservations (bounded, depth 16)

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_front -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_input_front.sv
prep -top klv_formal_input_front

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_input_front.sv
