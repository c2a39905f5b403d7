# Egress build elaboration check
read_slang -f rtl/egress.f --top sk_egress_top
hierarchy -check -top sk_egress_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top sk_egress_top
