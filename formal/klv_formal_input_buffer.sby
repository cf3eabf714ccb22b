# Input buffer: per-list order, no loss or duplication, truncation marks or error tails, slot returns (bounded, depth 8)

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_buffer klv_pkg.sv klv_ram_1r1w.sv klv_input_buffer.sv klv_formal_reset.sv klv_formal_input_buffer.sv
prep -top klv_formal_input_buffer

[files]
klv_formal_reset.sv
../rtl/klv_pkg.sv
../rtl/klv_ram_1r1w.sv
../rtl/klv_input_buffer.sv
klv_formal_input_buffer.sv
