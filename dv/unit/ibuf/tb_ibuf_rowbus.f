rtl/klv_pkg.sv
-f rtl/klv_prims.f
rtl/klv_input_buffer.sv
rtl/klv_input_buffer_checker.sv
rtl/klv_rowbus_arbiter.sv
rtl/klv_rowbus_arbiter_checker.sv
dv/unit/ibuf/tb_ibuf_rowbus.sv
