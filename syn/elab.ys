# Structural checks on the whole design
read_slang -f rtl/fsh.f --top fsh_top
hierarchy -check -top fsh_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -noinit
