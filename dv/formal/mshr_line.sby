[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . -G CHECK=0 wbl_rf_1r1w.v wbl_first_set.v wbl_l2_mshr_pick.v wbl_l2_mshr_drain.v wbl_l2_mshr_fill.v wbl_l2_mshr_query.v wbl_l2_mshr_alloc.v wbl_l2_mshr_targets.v wbl_l2_mshr_reads.v wbl_l2_mshr_tenants.v wbl_l2_mshr.v wbl_l2_mshr_harness.sv --top wbl_l2_mshr_harness
prep -flatten -top wbl_l2_mshr_harness
memory_map
opt -fast

[files]
../../rtl/include/wbl_defs.vh
../../rtl/slice/wbl_l2_fields.vh
../../rtl/lib/wbl_rf_1r1w.v
../../rtl/lib/wbl_first_set.v
../../rtl/slice/wbl_l2_mshr_pick.v
../../rtl/slice/wbl_l2_mshr_drain.v
../../rtl/slice/wbl_l2_mshr_fill.v
../../rtl/slice/wbl_l2_mshr_query.v
../../rtl/slice/wbl_l2_mshr_alloc.v
../../rtl/slice/wbl_l2_mshr_targets.v
../../rtl/slice/wbl_l2_mshr_reads.v
../../rtl/slice/wbl_l2_mshr_tenants.v
../../rtl/slice/wbl_l2_mshr.v
wbl_l2_mshr_harness.sv
