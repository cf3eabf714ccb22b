# Reduced router, the cover task of the CI check

[tasks]
cover

[options]
cover: mode cover
cover: depth 20

[engines]
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_router -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_router.sv
prep -top klv_formal_router

[files]
rtl ../../rtl
../klv_formal_reset.sv
../klv_formal_router.sv
