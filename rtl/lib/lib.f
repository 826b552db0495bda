+incdir+rtl/include
rtl/lib/wbl_ram_sp.v
rtl/lib/wbl_ram_2p.v
rtl/lib/wbl_fifo.v
rtl/lib/wbl_rr_arb.v
rtl/lib/wbl_credit_counter.v
