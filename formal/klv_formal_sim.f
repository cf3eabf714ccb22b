+define+KLV_SMALL
-f rtl/klv_router.f
formal/klv_formal_reset.sv
formal/klv_formal_vc_buffer.sv
formal/klv_formal_vc_buffer_checker.sv
formal/klv_formal_input_buffer.sv
formal/klv_formal_input_buffer_checker.sv
formal/klv_formal_input_front.sv
formal/klv_formal_input_front_checker.sv
formal/klv_formal_rr_arbiter.sv
formal/klv_formal_rr_arbiter_checker.sv
formal/klv_formal_output.sv
formal/klv_formal_output_checker.sv
formal/klv_formal_subswitch.sv
formal/klv_formal_subswitch_checker.sv
formal/klv_formal_switch.sv
formal/klv_formal_switch_checker.sv
formal/klv_formal_router.sv
formal/klv_formal_router_checker.sv
formal/klv_formal_sim.sv
