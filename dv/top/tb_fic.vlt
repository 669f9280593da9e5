`verilator_config

// One compiled copy of the FIC serves every instance
hier_block -module "fl_tb_fic_shell"
