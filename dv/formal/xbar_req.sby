# Request crossbar at reduced size: credit conservation, no lost or duplicated flit, and the
# bound on the tenant pick. Every task is an unbounded proof by PDR.
[tasks]
credits
flits
bound

[options]
mode prove

[engines]
abc pdr

[script]
credits: read_slang -I. -G CHECK=0 wbl_rr_arb.v wbl_credit_counter.v wbl_drr_arb.v wbl_xbar_req_input.v wbl_xbar_req_output.v wbl_xbar_req.v wbl_xbar_req_formal.sv --top wbl_xbar_req_formal
flits: read_slang -I. -G CHECK=1 wbl_rr_arb.v wbl_credit_counter.v wbl_drr_arb.v wbl_xbar_req_input.v wbl_xbar_req_output.v wbl_xbar_req.v wbl_xbar_req_formal.sv --top wbl_xbar_req_formal
bound: read_slang -I. -G CHECK=2 wbl_rr_arb.v wbl_credit_counter.v wbl_drr_arb.v wbl_xbar_req_input.v wbl_xbar_req_output.v wbl_xbar_req.v wbl_xbar_req_formal.sv --top wbl_xbar_req_formal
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
../../rtl/xbar/wbl_drr_arb.v
../../rtl/xbar/wbl_xbar_req_input.v
../../rtl/xbar/wbl_xbar_req_output.v
../../rtl/xbar/wbl_xbar_req.v
wbl_xbar_req_formal.sv
