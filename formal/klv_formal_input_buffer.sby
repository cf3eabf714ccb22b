# Input buffer under every pick (pop, bypass, early read): per-list order, no loss or duplication, one owner per slot, truncation marks or error tails, slot returns (bounded, depth 8)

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
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_input_buffer -y rtl --libext .sv rtl/klv_pkg.sv klv_formal_reset.sv klv_formal_input_buffer.sv
prep -top klv_formal_input_buffer

[files]
rtl ../rtl
klv_formal_reset.sv
klv_formal_input_buffer.sv
