# Reduced router with link partners: tracked packet, flow order, column and link VC owners, credits on every loop (bounded, depth 20)

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
bmc: abc bmc3

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_router -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_router.sv
prep -top klv_formal_router

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_router.sv
