rtl/klv_pkg.sv
-f rtl/klv_prims.f
rtl/klv_vc_buffer.sv
rtl/klv_vc_buffer_checker.sv
rtl/klv_subswitch_alloc.sv
rtl/klv_crossbar.sv
rtl/klv_tile_switch.sv
rtl/klv_tile_switch_checker.sv
dv/unit/switch/tb_tile_switch.sv
dv/unit/switch/tb_switch_shares.sv
