# Switch slice, unbounded attempt of the CI check (abc pdr)

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_switch klv_pkg.sv klv_rr_arbiter.sv klv_prio_arbiter.sv klv_wait_counter.sv klv_escalation_check.sv klv_deficit_counters.sv klv_popcount.sv klv_ram_1r1w.sv klv_vc_buffer.sv klv_subswitch_alloc.sv klv_crossbar.sv klv_tile_switch.sv klv_formal_reset.sv klv_formal_switch.sv
prep -top klv_formal_switch

[files]
../klv_formal_reset.sv
../../rtl/klv_pkg.sv
../../rtl/klv_rr_arbiter.sv
../../rtl/klv_prio_arbiter.sv
../../rtl/klv_wait_counter.sv
../../rtl/klv_escalation_check.sv
../../rtl/klv_deficit_counters.sv
../../rtl/klv_popcount.sv
../../rtl/klv_ram_1r1w.sv
../../rtl/klv_vc_buffer.sv
../../rtl/klv_subswitch_alloc.sv
../../rtl/klv_crossbar.sv
../../rtl/klv_tile_switch.sv
../klv_formal_switch.sv
