rtl/klv_ram_1r1w.sv
rtl/klv_vc_buffer.sv
rtl/klv_vc_buffer_checker.sv
dv/unit/switch/tb_vc_buffer.sv
