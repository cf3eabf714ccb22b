rtl/klv_pkg.sv
-f rtl/klv_prims.f
rtl/klv_route_unit.sv
rtl/klv_route_unit_checker.sv
rtl/klv_ugal_decide.sv
rtl/klv_ugal_decide_checker.sv
rtl/klv_adaptive_unit.sv
rtl/klv_adaptive_unit_checker.sv
rtl/klv_input_front_credit.sv
rtl/klv_input_front_credit_checker.sv
rtl/klv_input_front.sv
rtl/klv_input_front_checker.sv
rtl/klv_input_buffer.sv
rtl/klv_input_buffer_checker.sv
rtl/klv_rowbus_arbiter.sv
rtl/klv_rowbus_arbiter_checker.sv
rtl/klv_input_busy.sv
rtl/klv_input_port.sv
rtl/klv_vc_buffer.sv
rtl/klv_vc_buffer_checker.sv
rtl/klv_subswitch_alloc.sv
rtl/klv_crossbar.sv
rtl/klv_tile_switch.sv
rtl/klv_tile_switch_checker.sv
rtl/klv_output_alloc.sv
rtl/klv_output_alloc_checker.sv
rtl/klv_output_port.sv
rtl/klv_output_port_checker.sv
rtl/klv_congestion_est.sv
rtl/klv_congestion_est_checker.sv
rtl/klv_tile_output.sv
rtl/klv_tile_output_checker.sv
rtl/klv_regs_status.sv
rtl/klv_regs_global.sv
rtl/klv_regs_allotment.sv
rtl/klv_regs.sv
rtl/klv_regs_checker.sv
rtl/klv_config_stage.sv
rtl/klv_regs_row.sv
rtl/klv_regs_fanout.sv
rtl/klv_counter_bank.sv
rtl/klv_counter_bank_checker.sv
rtl/klv_congestion_relay.sv
rtl/klv_congestion_relay_checker.sv
rtl/klv_fault_ctrl.sv
rtl/klv_fault_ctrl_checker.sv
rtl/klv_tile_config.sv
rtl/klv_tile.sv
rtl/klv_router.sv
