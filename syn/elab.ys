# Elaboration checks, run after the design is read

hierarchy -check -top mw_spmv_top
proc
flatten
opt_clean

# Fail on any latch; the clock gate wrapper is the only intended one and is
# not yet instantiated
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u

# Fail on combinational loops, undriven and multiply driven nets
check -assert
