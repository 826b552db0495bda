+incdir+dv/common
+incdir+dv/l2mem
-f dv/checkers/lib_chk.f
-f dv/checkers/l2mem_chk.f
dv/common/wbl_axi_mem.sv
dv/l2mem/tb_l2mem.sv
