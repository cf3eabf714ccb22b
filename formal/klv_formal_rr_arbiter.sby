# Round-robin arbiter: a held request wins within N-1 lost advances (unbounded, N = 4)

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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_rr_arbiter -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_rr_arbiter.sv
prep -top klv_formal_rr_arbiter

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_rr_arbiter.sv
