# Hold repair budget for the CTS and global route steps

# Let hold repair insert buffers on every input bit. The minimum input delay
# of 20 ps is shorter than the clock tree, so each input bit needs a chain of
# hold buffers, more than the default budget of 20% of the instances.
if {[llength [info commands flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent 60 {*}$args
  }
}
