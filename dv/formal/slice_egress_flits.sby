# Bounded at ten cycles from reset.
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
read_verilog -formal -I. wbl_ram_sp.v wbl_slice_egress.v
read_verilog -formal -sv -I. wbl_slice_egress_flits.sv
prep -top wbl_slice_egress_flits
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
../../rtl/xbar/wbl_slice_egress.v
wbl_slice_egress_flits.sv
