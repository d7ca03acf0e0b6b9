# Mweru-SpMV timing constraints, times in picoseconds

set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Apply separate minimum and maximum delays on every data port
set data_inputs [delete_from_list [all_inputs] [get_ports {clk}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The Q-channel request is asynchronous and enters through a synchronizer
if {[llength [get_ports -quiet qreq_n]] > 0} {
  set_false_path -from [get_ports qreq_n]
}
