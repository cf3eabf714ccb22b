# Reduced router, bounded at depth 22, past the CI budget (abc bmc3)

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 22

[engines]
bmc: abc bmc3

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_router -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_router.sv
prep -top klv_formal_router

[files]
rtl ../../rtl
../klv_formal_reset.sv
../klv_formal_router.sv
