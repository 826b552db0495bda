+incdir+rtl/include
rtl/xbar/wbl_rr_pick.v
rtl/xbar/wbl_drr_arb.v
rtl/xbar/wbl_xbar_req_input.v
rtl/xbar/wbl_xbar_req_output.v
rtl/xbar/wbl_xbar_req.v
rtl/xbar/wbl_slice_ingress.v
rtl/xbar/wbl_slice_egress.v
rtl/xbar/wbl_xbar_rsp.v
