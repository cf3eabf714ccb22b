# Output port: one owner per link VC from head to tail, credit conservation, open packets keep moving (unbounded)

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_output klv_pkg.sv klv_rr_arbiter.sv klv_prio_arbiter.sv klv_wait_counter.sv klv_escalation_check.sv klv_deficit_counters.sv klv_output_alloc.sv klv_output_port.sv klv_formal_reset.sv klv_formal_output.sv
prep -top klv_formal_output

[files]
klv_formal_reset.sv
../rtl/klv_pkg.sv
../rtl/klv_rr_arbiter.sv
../rtl/klv_prio_arbiter.sv
../rtl/klv_wait_counter.sv
../rtl/klv_escalation_check.sv
../rtl/klv_deficit_counters.sv
../rtl/klv_output_alloc.sv
../rtl/klv_output_port.sv
klv_formal_output.sv
