`verilator_config
// Line points only in the RTL that is measured. The testbench and the bound checkers get
// none, which keeps their cover properties but not their lines.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_checker.sv"
