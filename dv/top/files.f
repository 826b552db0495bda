+incdir+dv/common
+incdir+rtl/include
+incdir+dv/top
-f dv/checkers/lib_chk.f
-f dv/checkers/ctrl_chk.f
-f dv/checkers/slice_chk.f
dv/checkers/wbl_xbar_req_chk.sv
dv/checkers/wbl_xbar_req_output_chk.sv
dv/checkers/wbl_xbar_rsp_chk.sv
dv/checkers/wbl_drr_arb_chk.sv
dv/checkers/wbl_slice_ingress_chk.sv
dv/checkers/wbl_slice_egress_chk.sv
dv/checkers/wbl_l2_mem_chk.sv
dv/checkers/wbl_axi_mgr_chk.sv
dv/checkers/wbl_axi_issue_chk.sv
dv/checkers/wbl_tag_cache_chk.sv
dv/checkers/wbl_tag_joins_chk.sv
dv/checkers/wbl_wbb_chk.sv
dv/checkers/wbl_wbb_space_chk.sv
dv/checkers/wbl_wbb_track_chk.sv
dv/checkers/wbl_one_response_chk.sv
dv/checkers/wbl_probe_router_chk.sv
dv/common/wbl_ref_model.sv
dv/common/wbl_axi_mem.sv
dv/common/wbl_sm_agent.sv
dv/common/wbl_sm_bfm.sv
dv/common/wbl_apb_bfm.sv
dv/common/wbl_probe_bfm.sv
dv/top/tb_top.vlt
dv/top/tb_top.sv
