# Input buffer, unbounded attempts of the CI check with the induction lemmas (k-induction and abc pdr)

[tasks]
induction
pdr

[options]
induction: mode prove
induction: depth 2
pdr: mode prove

[engines]
induction: smtbmc yices
pdr: abc pdr

[script]
read_slang -D FORMAL -D KLV_FORMAL_LEMMAS -D KLV_SMALL --top klv_formal_input_buffer -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_input_buffer.sv
prep -top klv_formal_input_buffer
memory_map
opt -fast

[files]
rtl ../../rtl
../klv_formal_reset.sv
../klv_formal_input_buffer.sv
