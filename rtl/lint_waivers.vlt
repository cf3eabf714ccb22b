`verilator_config
// The package holds constants for both builds and for software, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/klv_pkg.sv"
// The synchronizer output is the asynchronous reset of the block, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/klv_reset_sync.sv"
