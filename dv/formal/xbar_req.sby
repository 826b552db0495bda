# Request crossbar at reduced size: credit conservation, no lost or duplicated flit, and the
# bound on the tenant pick. The credits are proved unbounded by PDR. PDR did not finish on the
# other two, so they are bounded proofs: flits to 14 cycles and the pick bound to 30 cycles
# after reset.
[tasks]
credits prove
flits bmc
bound bmc

[options]
prove: mode prove
bmc: mode bmc
flits: depth 14
bound: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
credits: read_slang -I. -G CHECK=0 wbl_rr_arb.v wbl_credit_counter.v wbl_rr_pick.v wbl_drr_arb.v wbl_xbar_req_input.v wbl_xbar_req_output.v wbl_xbar_req.v wbl_xbar_req_formal.sv --top wbl_xbar_req_formal
flits: read_slang -I. -G CHECK=1 wbl_rr_arb.v wbl_credit_counter.v wbl_rr_pick.v wbl_drr_arb.v wbl_xbar_req_input.v wbl_xbar_req_output.v wbl_xbar_req.v wbl_xbar_req_formal.sv --top wbl_xbar_req_formal
bound: read_slang -I. -G CHECK=2 wbl_rr_arb.v wbl_credit_counter.v wbl_rr_pick.v wbl_drr_arb.v wbl_xbar_req_input.v wbl_xbar_req_output.v wbl_xbar_req.v wbl_xbar_req_formal.sv --top wbl_xbar_req_formal
prep -top wbl_xbar_req_formal
flatten
memory_map
opt -full
opt_clean -purge

[files]
../../rtl/include/wbl_defs.vh
../../rtl/include/wbl_functions.vh
../../rtl/lib/wbl_rr_arb.v
../../rtl/lib/wbl_credit_counter.v
../../rtl/xbar/wbl_rr_pick.v
../../rtl/xbar/wbl_drr_arb.v
../../rtl/xbar/wbl_xbar_req_input.v
../../rtl/xbar/wbl_xbar_req_output.v
../../rtl/xbar/wbl_xbar_req.v
wbl_xbar_req_formal.sv
