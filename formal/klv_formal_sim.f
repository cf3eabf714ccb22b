+define+KLV_SMALL
rtl/klv_pkg.sv
-f rtl/klv_prims.f
rtl/klv_vc_buffer.sv
rtl/klv_vc_buffer_checker.sv
rtl/klv_output_alloc.sv
rtl/klv_output_alloc_checker.sv
rtl/klv_output_port.sv
rtl/klv_output_port_checker.sv
formal/klv_formal_vc_buffer.sv
formal/klv_formal_vc_buffer_checker.sv
formal/klv_formal_rr_arbiter.sv
formal/klv_formal_rr_arbiter_checker.sv
formal/klv_formal_output.sv
formal/klv_formal_output_checker.sv
formal/klv_formal_sim.sv
