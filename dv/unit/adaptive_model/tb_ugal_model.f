rtl/klv_pkg.sv
rtl/klv_ugal_decide.sv
rtl/klv_ugal_decide_checker.sv
dv/tb/klv_tb_model_pkg.sv
dv/unit/adaptive_model/tb_ugal_model.sv
