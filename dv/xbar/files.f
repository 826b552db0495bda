// keep the testbench loops rolled, which keeps the build short
--unroll-stmts 200
+incdir+dv/xbar
-f dv/checkers/lib_chk.f
dv/checkers/wbl_xbar_req_chk.sv
dv/checkers/wbl_xbar_req_output_chk.sv
dv/checkers/wbl_xbar_rsp_chk.sv
dv/checkers/wbl_drr_arb_chk.sv
dv/checkers/wbl_slice_ingress_chk.sv
dv/checkers/wbl_slice_egress_chk.sv
dv/xbar/tb_xbar.vlt
dv/xbar/tb_xbar.sv
