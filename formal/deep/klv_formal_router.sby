# Reduced router, bounded at depth 22, past the CI budget (abc bmc3)

[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 22

[engines]
bmc: abc bmc3

[script]
read_slang -D FORMAL -D KLV_SMALL --top klv_formal_router klv_pkg.sv klv_route_unit.sv klv_ugal_decide.sv klv_adaptive_unit.sv klv_input_front.sv klv_input_buffer.sv klv_rowbus_arbiter.sv klv_input_busy.sv klv_input_port.sv klv_vc_buffer.sv klv_subswitch_alloc.sv klv_crossbar.sv klv_tile_switch.sv klv_output_alloc.sv klv_output_port.sv klv_congestion_est.sv klv_tile_output.sv klv_regs_status.sv klv_regs.sv klv_config_stage.sv klv_regs_row.sv klv_regs_fanout.sv klv_counter_bank.sv klv_congestion_relay.sv klv_fault_ctrl.sv klv_tile_config.sv klv_tile.sv klv_router.sv klv_rr_arbiter.sv klv_prio_arbiter.sv klv_wrr_arbiter.sv klv_deficit_counters.sv klv_dwrr_arbiter.sv klv_wait_counter.sv klv_escalation_check.sv klv_age_clock.sv klv_fifo.sv klv_ram_1r1w.sv klv_ram_1rw.sv klv_reset_sync.sv klv_lfsr.sv klv_popcount.sv  klv_formal_reset.sv klv_formal_router.sv
prep -top klv_formal_router

[files]
../klv_formal_reset.sv
../../rtl/klv_pkg.sv
../../rtl/klv_route_unit.sv
../../rtl/klv_ugal_decide.sv
../../rtl/klv_adaptive_unit.sv
../../rtl/klv_input_front.sv
../../rtl/klv_input_buffer.sv
../../rtl/klv_rowbus_arbiter.sv
../../rtl/klv_input_busy.sv
../../rtl/klv_input_port.sv
../../rtl/klv_vc_buffer.sv
../../rtl/klv_subswitch_alloc.sv
../../rtl/klv_crossbar.sv
../../rtl/klv_tile_switch.sv
../../rtl/klv_output_alloc.sv
../../rtl/klv_output_port.sv
../../rtl/klv_congestion_est.sv
../../rtl/klv_tile_output.sv
../../rtl/klv_regs_status.sv
../../rtl/klv_regs.sv
../../rtl/klv_config_stage.sv
../../rtl/klv_regs_row.sv
../../rtl/klv_regs_fanout.sv
../../rtl/klv_counter_bank.sv
../../rtl/klv_congestion_relay.sv
../../rtl/klv_fault_ctrl.sv
../../rtl/klv_tile_config.sv
../../rtl/klv_tile.sv
../../rtl/klv_router.sv
../../rtl/klv_rr_arbiter.sv
../../rtl/klv_prio_arbiter.sv
../../rtl/klv_wrr_arbiter.sv
../../rtl/klv_deficit_counters.sv
../../rtl/klv_dwrr_arbiter.sv
../../rtl/klv_wait_counter.sv
../../rtl/klv_escalation_check.sv
../../rtl/klv_age_clock.sv
../../rtl/klv_fifo.sv
../../rtl/klv_ram_1r1w.sv
../../rtl/klv_ram_1rw.sv
../../rtl/klv_reset_sync.sv
../../rtl/klv_lfsr.sv
../../rtl/klv_popcount.sv
../klv_formal_router.sv
