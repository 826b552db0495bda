+incdir+rtl/include
rtl/amo/wbl_fp32_add.v
rtl/amo/wbl_atomic_alu.v
