-f dv/checkers/lib_chk.f
-f dv/checkers/ctrl_chk.f
dv/ctrl/tb_ctrl.sv
