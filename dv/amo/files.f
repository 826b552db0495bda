dv/checkers/wbl_atomic_alu_chk.sv
dv/amo/tb_amo.sv
