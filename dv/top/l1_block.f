-f dv/checkers/lib_chk.f
dv/checkers/wbl_l1_chk.sv
dv/checkers/wbl_l1_miss_chk.sv
dv/checkers/wbl_l1_tgt_chk.sv
dv/checkers/wbl_l1_queue_chk.sv
