# Whole-design elaboration checks
read_slang -f rtl/emp_top.f --top emp_top
hierarchy -check -top emp_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
