# Input buffer, unbounded attempt of the CI check (abc pdr)

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_buffer -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_input_buffer.sv
prep -top klv_formal_input_buffer

[files]
rtl ../../rtl
../klv_formal_reset.sv
../klv_formal_input_buffer.sv
