# Whole-design elaboration checks
read_slang -f rtl/lmc.f --top lmc_top -I rtl
hierarchy -check -top lmc_top
proc
flatten
opt_clean

# Reject latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Reject combinational loops, undriven and multiply driven nets
check -assert
