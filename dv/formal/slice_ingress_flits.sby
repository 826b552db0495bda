# Bounded at ten cycles from reset. A squashed two-flit request replayed on the second lap of
# its channel is first reached at step 9, which the cover task checks.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal -I. wbl_small_tenants.vh
read_verilog -formal -I. wbl_ram_sp.v wbl_drr_arb_free.v wbl_slice_ingress.v
read_verilog -formal -sv -I. wbl_slice_ingress_flits.sv
prep -top wbl_slice_ingress_flits
flatten
memory_map
setundef -zero -init
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/wbl_defs.vh
wbl_small_tenants.vh
../../rtl/lib/wbl_ram_sp.v
wbl_drr_arb_free.v
../../rtl/xbar/wbl_slice_ingress.v
wbl_slice_ingress_flits.sv
