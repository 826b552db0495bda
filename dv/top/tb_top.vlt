`verilator_config

// keep one copy of each replicated unit, so that the testbench and the design compile apart
no_inline -module "wbl_top"
no_inline -module "wbl_slice"
no_inline -module "wbl_axi_mem"
no_inline -module "wbl_sm_bfm"
