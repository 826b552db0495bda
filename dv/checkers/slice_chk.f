dv/checkers/wbl_l2_tags_chk.sv
dv/checkers/wbl_l2_data_chk.sv
dv/checkers/wbl_l2_mshr_chk.sv
dv/checkers/wbl_l2_pipe_front_chk.sv
dv/checkers/wbl_l2_commit_chk.sv
dv/checkers/wbl_l2_wake_chk.sv
dv/checkers/wbl_l2_amo_slots_chk.sv
dv/checkers/wbl_l2_resp_chk.sv
dv/checkers/wbl_l2_sys_chk.sv
dv/checkers/wbl_l2_sys_markers_chk.sv
dv/checkers/wbl_l2_release_chk.sv
dv/checkers/wbl_slice_chk.sv
dv/checkers/wbl_slice_maint_chk.sv
dv/checkers/wbl_mshr_reserve_chk.sv
dv/checkers/wbl_slice_probe_chk.sv
dv/checkers/wbl_way_owner_chk.sv
dv/checkers/wbl_l2_shared_chk.sv
dv/checkers/wbl_l2_commit_cover_chk.sv
dv/checkers/wbl_tag_wait_chk.sv
