# Elaboration check of one build

yosys -import

set build $::env(MW_BUILD)
set models [lsort [glob -nocomplain dv/models/*.v]]

# Read the macros as black boxes, then the design
foreach model $models {
  read_verilog -lib $model
}
read_slang --top mw_spmv_top -f rtl/mw_${build}.f
hierarchy -check -top mw_spmv_top
proc
flatten
opt_clean

# Fail on latches other than the clock gate's
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u w:*u_clk_gate* %ci:+\[Q\] %d

# Fail on loops, undriven and multiply driven nets
check -assert
