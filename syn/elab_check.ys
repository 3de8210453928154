hierarchy -check -top jm_mxu_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert
