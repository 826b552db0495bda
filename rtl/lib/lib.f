+incdir+rtl/include
rtl/lib/wbl_ram_sp.v
rtl/lib/wbl_rf_1r1w.v
rtl/lib/wbl_first_set.v
rtl/lib/wbl_fifo_ctrl.v
rtl/lib/wbl_fifo.v
rtl/lib/wbl_rr_arb.v
rtl/lib/wbl_credit_counter.v
