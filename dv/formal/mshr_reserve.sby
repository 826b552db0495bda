[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . wbl_rf_1r1w.v wbl_first_set.v wbl_l2_mshr.v wbl_l2_mshr_reserve_harness.sv --top wbl_l2_mshr_reserve_harness
prep -flatten -top wbl_l2_mshr_reserve_harness
memory_map
opt -fast

[files]
../../rtl/include/wbl_defs.vh
../../rtl/slice/wbl_l2_fields.vh
../../rtl/lib/wbl_rf_1r1w.v
../../rtl/lib/wbl_first_set.v
../../rtl/slice/wbl_l2_mshr.v
wbl_l2_mshr_reserve_harness.sv
