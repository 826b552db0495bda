dv/checkers/wbl_l2_mem_chk.sv
dv/checkers/wbl_wbb_chk.sv
dv/checkers/wbl_wbb_space_chk.sv
dv/checkers/wbl_wbb_track_chk.sv
dv/checkers/wbl_axi_mgr_chk.sv
dv/checkers/wbl_axi_issue_chk.sv
dv/checkers/wbl_tag_ops_chk.sv
dv/checkers/wbl_tag_joins_chk.sv
dv/checkers/wbl_tag_cache_chk.sv
