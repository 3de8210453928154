hierarchy -check
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
