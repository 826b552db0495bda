# elaboration check of the design read before: no latch, loop, undriven or multiply driven net
hierarchy -check -auto-top
proc
opt_clean
select -list t:$dlatch t:$adlatch t:$dlatchsr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
