rtl/klv_pkg.sv
-f rtl/klv_prims.f
rtl/klv_subswitch_alloc.sv
dv/unit/switch/tb_subswitch_age.sv
