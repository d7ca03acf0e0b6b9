# Static timing of a synthesized unit at the slow corner

foreach lib [split $::env(MW_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(MW_NETLIST)
link_design $::env(MW_DESIGN)
read_sdc $::env(MW_SDC)
report_checks -path_delay max -fields {slew cap fanout} -digits 1
report_wns
report_tns
