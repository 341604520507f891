# Whole-design elaboration at the default build, run from the repository root
read_slang -f rtl/fmg_ofdmrx.f --top fmg_ofdmrx
hierarchy -check -top fmg_ofdmrx
proc
flatten
opt_clean

# No latch may be left once processes are converted
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Combinational loops, undriven and multiply driven nets
check -assert
