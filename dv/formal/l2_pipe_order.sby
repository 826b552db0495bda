# Bounded at 12 cycles from reset.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal -I. wbl_l2_pipe_front.v
read_verilog -formal -sv -I. wbl_l2_pipe_order.sv
prep -top wbl_l2_pipe_order
flatten
memory_map
setundef -zero -init
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/wbl_defs.vh
../../rtl/include/wbl_functions.vh
../../rtl/slice/wbl_l2_fields.vh
../../rtl/slice/wbl_l2_pipe_front.v
wbl_l2_pipe_order.sv
