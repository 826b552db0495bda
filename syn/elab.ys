# whole-design elaboration check: no latch, loop, undriven or multiply driven net
read_slang -f rtl/wbl.f --top wbl_top --best-effort-hierarchy
hierarchy -check -top wbl_top
proc
opt_clean
select -list t:$dlatch t:$adlatch t:$dlatchsr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
