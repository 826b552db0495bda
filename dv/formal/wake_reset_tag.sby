[tasks]
prove
cover
short

[options]
prove: mode prove
cover: mode cover
cover: depth 12
short: mode bmc
short: depth 12
short: expect fail

[engines]
prove: abc pdr
cover: smtbmc yices
short: smtbmc yices

[script]
read_verilog -formal -I. wbl_l2_wake.v
read_verilog -formal -I. wbl_l2_wake_mutant33.v
read_verilog -formal -I. wbl_l2_wake_reset_miter.sv
chparam -set TAG_QUIET 4 wbl_l2_wake_reset_miter
short: chparam -set TAG_QUIET 3 wbl_l2_wake_reset_miter
prep -top wbl_l2_wake_reset_miter

[files]
../../rtl/include/wbl_defs.vh
../../rtl/slice/wbl_l2_fields.vh
../../rtl/slice/wbl_l2_wake.v
../../build/formal/wbl_l2_wake_mutant33.v
wbl_l2_wake_reset_miter.sv
