# Buffer limit of timing repair

# Pass -max_buffer_percent MW_MAX_BUFFER_PERCENT to every repair_timing call
# of the step. The flow has no setting of its own for the limit, whose default
# is 20% of the instances.
if {[info commands mw_flow_repair_timing] eq ""} {
  rename repair_timing mw_flow_repair_timing
  proc repair_timing {args} {
    mw_flow_repair_timing {*}$args -max_buffer_percent $::env(MW_MAX_BUFFER_PERCENT)
  }
  puts "pnr: timing repair may insert buffers up to $::env(MW_MAX_BUFFER_PERCENT)% of the instances"
}
