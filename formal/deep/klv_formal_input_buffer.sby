# Input buffer, unbounded attempt of the CI check (abc pdr)

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_buffer klv_pkg.sv klv_ram_1r1w.sv klv_input_buffer.sv klv_formal_reset.sv klv_formal_input_buffer.sv
prep -top klv_formal_input_buffer

[files]
../klv_formal_reset.sv
../../rtl/klv_pkg.sv
../../rtl/klv_ram_1r1w.sv
../../rtl/klv_input_buffer.sv
../klv_formal_input_buffer.sv
