+define+KLV_SMALL
rtl/klv_pkg.sv
rtl/klv_ram_1r1w.sv
rtl/klv_rr_arbiter.sv
rtl/klv_prio_arbiter.sv
rtl/klv_wait_counter.sv
rtl/klv_escalation_check.sv
rtl/klv_deficit_counters.sv
rtl/klv_deficit_counters_checker.sv
rtl/klv_arbiter_checker.sv
rtl/klv_vc_buffer.sv
rtl/klv_vc_buffer_checker.sv
rtl/klv_output_alloc.sv
rtl/klv_output_alloc_checker.sv
rtl/klv_output_port.sv
rtl/klv_output_port_checker.sv
formal/klv_formal_reset.sv
formal/klv_formal_vc_buffer.sv
formal/klv_formal_vc_buffer_checker.sv
formal/klv_formal_rr_arbiter.sv
formal/klv_formal_rr_arbiter_checker.sv
formal/klv_formal_output.sv
formal/klv_formal_output_checker.sv
formal/klv_formal_sim.sv
