# Mweru-SpMV timing constraints, times in picoseconds

set clk_period 2500
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set top_name mw_spmv_top

# Give a unit without a clock port a virtual clk of the same period. Such a
# unit (the SECDED encoder and decoder) sits between flops of its parent, so
# its port delays are taken from the ideal edge of that clock, as they are at
# the top level.
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clk_period $clock_ports
} else {
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] $clock_ports]
set design_name [get_name [[sta::top_instance] cell]]

if {$design_name eq $top_name || [llength $clock_ports] == 0} {
  # Apply separate minimum and maximum delays on every data port
  set_input_delay -max $io_max -clock clk $data_inputs
  set_input_delay -min $io_min -clock clk $data_inputs
  set_output_delay -max $io_max -clock clk [all_outputs]
  set_output_delay -min $io_min -clock clk [all_outputs]
} else {
  # Take the clock pin of the first flop as the reference. No unit holds a
  # clock gate, so every flop of a unit sits at the same depth of the tree.
  if {[llength [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*" *]] > 0} {
    error "constraint.sdc: $design_name gates its own clock, so no flop is a safe reference"
  }
  set reference_pin {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFFH* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set reference_pin $pin
      break
    }
  }
  if {[llength $reference_pin] == 0} {
    error "constraint.sdc: $design_name has no flop to reference the port delays to"
  }

  # Time the minimum delays of a unit from the clock at one of its own flops.
  # In the top level every unit port faces a flop on the same clock tree, so
  # a minimum delay taken from the ideal clock edge would ask hold repair for
  # a buffer chain as long as the insertion delay on every input bit. OpenSTA
  # keeps one reference pin per port and clock edge, so the maximum delays
  # move to a virtual clock of the same period and uncertainty, which times
  # them exactly as the ideal edge of clk did.
  create_clock -name clk_io -period $clk_period
  set_clock_uncertainty 50 [get_clocks clk_io]
  set_input_delay -max $io_max -clock clk_io $data_inputs
  set_input_delay -min $io_min -clock clk -reference_pin $reference_pin -add_delay $data_inputs
  set_output_delay -max $io_max -clock clk_io [all_outputs]
  set_output_delay -min $io_min -clock clk -reference_pin $reference_pin -add_delay [all_outputs]
}

# Cut every path from the Q-channel request. qreq_n is asynchronous to clk and
# reaches only the first flop of the two-flop synchronizer in mw_pwr, so a
# setup or hold check on it has no meaning and repair would only pad it.
if {[llength [get_ports -quiet qreq_n]] > 0} {
  set_false_path -from [get_ports qreq_n]
}
