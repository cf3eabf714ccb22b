# Input front: every flit written or counted as dropped, credits, allotment and reservations (unbounded, k-induction)

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_front -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_input_front.sv
prep -top klv_formal_input_front

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_input_front.sv
