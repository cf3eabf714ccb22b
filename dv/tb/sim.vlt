`verilator_config
// The 64 tiles are one hierarchical block, verilated once, so the testbench builds in minutes
hier_block -module "klv_tile"
