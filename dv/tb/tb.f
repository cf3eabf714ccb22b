+incdir+dv/tb
+incdir+dv/tests
dv/tb/klv_tb_model_pkg.sv
dv/tb/klv_tb_sb_pkg.sv
dv/tb/klv_tb_link_pkg.sv
dv/tb/klv_tb_errmodel_pkg.sv
dv/tb/klv_tb_link_bfm.sv
dv/tb/klv_tb_apb_bfm.sv
dv/tb/klv_tb_watchdog.sv
dv/tb/klv_tb_probe.sv
dv/tb/klv_tb_age_probe.sv
dv/tb/klv_tb_cover.sv
dv/tb/klv_tb_top.sv
