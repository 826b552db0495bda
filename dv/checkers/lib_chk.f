dv/checkers/wbl_handshake_chk.sv
dv/checkers/wbl_fifo_chk.sv
dv/checkers/wbl_rr_arb_chk.sv
dv/checkers/wbl_credit_counter_chk.sv
