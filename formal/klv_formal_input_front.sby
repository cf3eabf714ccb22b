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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_front klv_pkg.sv klv_rr_arbiter.sv klv_input_front.sv klv_formal_reset.sv klv_formal_input_front.sv
prep -top klv_formal_input_front

[files]
klv_formal_reset.sv
../rtl/klv_pkg.sv
../rtl/klv_rr_arbiter.sv
../rtl/klv_input_front.sv
klv_formal_input_front.sv
