# Input front, unbounded attempt of the CI check (abc pdr)

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_front klv_pkg.sv klv_rr_arbiter.sv klv_input_front.sv klv_formal_reset.sv klv_formal_input_front.sv
prep -top klv_formal_input_front

[files]
../klv_formal_reset.sv
../../rtl/klv_pkg.sv
../../rtl/klv_rr_arbiter.sv
../../rtl/klv_input_front.sv
../klv_formal_input_front.sv
