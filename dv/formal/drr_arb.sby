# Deficit arbiter alone with free inputs, by k-induction at depth 3, at the ingress settings
# (N 3 and 9, debt limit) and the crossbar settings (N 3 and 8, no limit). The cover task takes
# the properties as assumptions, so that every cover is reached by the intended arithmetic.
[tasks]
ingress
ingress9
crossbar
crossbar8
cover

[options]
ingress: mode prove
ingress9: mode prove
crossbar: mode prove
crossbar8: mode prove
ingress: depth 3
ingress9: depth 3
crossbar: depth 3
crossbar8: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
ingress: read_slang -I. -G N=3 -G DEFICIT_W=12 -G LATE_CHARGE=0 -G DEBT_LIMIT=1 wbl_rr_pick.v wbl_drr_arb.v wbl_drr_arb_formal.sv --top wbl_drr_arb_formal
ingress9: read_slang -I. -G N=9 -G DEFICIT_W=12 -G LATE_CHARGE=0 -G DEBT_LIMIT=1 wbl_rr_pick.v wbl_drr_arb.v wbl_drr_arb_formal.sv --top wbl_drr_arb_formal
crossbar: read_slang -I. -G N=3 -G DEFICIT_W=11 -G LATE_CHARGE=1 -G DEBT_LIMIT=0 wbl_rr_pick.v wbl_drr_arb.v wbl_drr_arb_formal.sv --top wbl_drr_arb_formal
crossbar8: read_slang -I. -G N=8 -G DEFICIT_W=11 -G LATE_CHARGE=1 -G DEBT_LIMIT=0 wbl_rr_pick.v wbl_drr_arb.v wbl_drr_arb_formal.sv --top wbl_drr_arb_formal
cover: read_slang -I. -G N=3 -G DEFICIT_W=12 -G LATE_CHARGE=0 -G DEBT_LIMIT=1 wbl_rr_pick.v wbl_drr_arb.v wbl_drr_arb_formal.sv --top wbl_drr_arb_formal
prep -top wbl_drr_arb_formal
flatten
memory_map
opt -full
opt_clean -purge
cover: chformal -assert2assume

[files]
../../rtl/include/wbl_defs.vh
../../rtl/xbar/wbl_rr_pick.v
../../rtl/xbar/wbl_drr_arb.v
wbl_drr_arb_formal.sv
