+incdir+dv/common
-f dv/checkers/lib_chk.f
-f dv/checkers/slice_chk.f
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
dv/common/wbl_axi_mem.sv
dv/slice_smoke/tb_slice_smoke.sv
