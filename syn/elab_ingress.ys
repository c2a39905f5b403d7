# Ingress build elaboration check
read_slang -f rtl/ingress.f --top sk_ingress_top
hierarchy -check -top sk_ingress_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top sk_ingress_top
