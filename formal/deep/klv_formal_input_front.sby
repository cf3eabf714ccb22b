# Input front, unbounded attempt of the CI check (abc pdr)

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_front -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_input_front.sv
prep -top klv_formal_input_front

[files]
rtl ../../rtl
../klv_formal_reset.sv
../klv_formal_input_front.sv
