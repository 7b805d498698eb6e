read_slang -F rtl/hv_avc.f --top hv_top
hierarchy -check -top hv_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat
