`verilator_config
hier_block -module "jm_pe_col_large"
