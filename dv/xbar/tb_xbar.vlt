`verilator_config
// one copy of the code per module, shared by its instances, keeps the build short
no_inline -module "wbl_slice_ingress"
no_inline -module "wbl_slice_egress"
no_inline -module "wbl_xbar_req_output"
no_inline -module "wbl_xbar_req_input"
no_inline -module "wbl_rr_arb"
no_inline -module "wbl_drr_arb"
