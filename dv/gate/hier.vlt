// Hierarchical blocks of the netlist testbench

`verilator_config

hier_block -module "bbl_slice"
