# Slow-corner timing of one synthesized unit

puts "sta: reading libraries and netlist"
foreach lib $::env(MW_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MW_NETLIST)
link_design $::env(MW_DESIGN)
read_sdc $::env(MW_SDC)

# Find the pins, or else the nets, that a pattern names
proc through_objects {pattern} {
  set objects [get_pins -quiet $pattern]
  if {[llength $objects] == 0} {
    set objects [get_nets -quiet $pattern]
  }
  return $objects
}

# Collect the reset network, the cells that rst_n reaches before it meets any
# other signal, buffers and inverters in practice
proc reset_network {port} {
  set drivers [list [sta::get_port_pin $port]]
  set cells {}
  array set on_network {}
  array set taken {}
  for {set index 0} {$index < [llength $drivers]} {incr index} {
    set driver [lindex $drivers $index]

    # Mark the leaf loads of the driver's net, through every level
    set loads {}
    set iterator [$driver connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {![$pin is_hierarchical] && ![$pin is_top_level_port]
          && [get_property $pin direction] eq "input"} {
        set on_network([get_full_name $pin]) 1
        lappend loads $pin
      }
    }
    $iterator finish

    # Take a cell once every input of it lies on the network
    foreach pin $loads {
      set instance [$pin instance]
      set name [get_full_name $instance]
      if {[info exists taken($name)]} {
        continue
      }
      set inputs [get_pins -of_objects $instance -filter "direction == input"]
      set outputs [get_pins -of_objects $instance -filter "direction == output"]
      if {[llength $outputs] == 0} {
        continue
      }
      set whole 1
      foreach input $inputs {
        if {![info exists on_network([get_full_name $input])]} {
          set whole 0
          break
        }
      }
      if {$whole} {
        set taken($name) 1
        lappend cells $instance
        lappend drivers {*}$outputs
      }
    }
  }
  return $cells
}

# Time rst_n with an ideal network. Its fanout is buffered only in placement,
# so the cells of the network get zero delay and zero output transition, and
# every gate and flop that rst_n reaches is timed from the port's input delay.
# OpenSTA ignores set_ideal_network, so the arcs are annotated one by one.
set reset_ports [get_ports -quiet rst_n]
set reset_cells {}
if {[llength $reset_ports] > 0} {
  set reset_cells [reset_network $reset_ports]
  foreach instance $reset_cells {
    set inputs [get_pins -of_objects $instance -filter "direction == input"]
    foreach output [get_pins -of_objects $instance -filter "direction == output"] {
      foreach input $inputs {
        set_assigned_delay -cell -from $input -to $output 0
      }
      set_assigned_transition 0 $output
    }
  }
  puts "sta: rst_n timed as an ideal network of [llength $reset_cells] cells"
}

# Flag unclocked registers, unconstrained endpoints and loops
check_setup -verbose -no_clock -unconstrained_endpoints -loops

# Report port paths and reset paths apart from register paths
group_path -name input -from [delete_from_list [all_inputs] $reset_ports]
group_path -name output -to [all_outputs]
if {[llength $reset_ports] > 0} {
  group_path -name rst_n -from $reset_ports
}

puts "sta: worst path of each group"
report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} -digits 1
if {[info exists ::env(MW_THROUGH)]} {
  foreach pattern $::env(MW_THROUGH) {
    set pins [through_objects $pattern]
    if {[llength $pins] > 0} {
      puts "sta: worst path through $pattern"
      report_checks -path_delay max -through $pins -fields {slew cap fanout} -digits 1
    }
  }
}
report_wns -digits 1
report_tns -digits 1

# Find the enable pins of the library clock gates
set gate_pins {}
set gate_cells [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*" *]
if {[llength $gate_cells] > 0} {
  set gate_pins [get_pins -of_objects $gate_cells -filter "direction == input && name == ENA"]
}

# Report the clock gating setup checks on those pins
if {[llength $gate_pins] > 0} {
  puts "sta: worst clock gating check"
  report_checks -path_delay max -to $gate_pins -fields {slew cap fanout} -digits 1
  puts "sta: clock gating check of each gate"
  foreach pin $gate_pins {
    set path_ends [find_timing_paths -path_delay max -to $pin -sort_by_slack]
    if {[llength $path_ends] == 0} {
      puts [format "  %-40s unconstrained" [get_full_name $pin]]
    } else {
      puts [format "  %-40s %8.1f" [get_full_name $pin] [expr {[[lindex $path_ends 0] slack] * 1e12}]]
    }
  }
}

# Name an endpoint by its port, or by its pin and the nets its cell drives
proc describe {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  set instance [$pin instance]
  set nets {}
  foreach output [get_pins -of_objects $instance -filter "direction == output"] {
    lappend nets [get_full_name [get_nets -of_objects $output]]
  }
  return "[get_full_name $pin] ([[$instance cell] name], drives [join $nets {, }])"
}

# List the pins of a path from its launching element, past the clock network
# A register clocked through a gate has the gate in its clock path, so the
# list starts at the clock pin of the instance that owns the start point.
proc data_pins {path_end} {
  set start [get_property $path_end startpoint]
  set pins [lreverse [[$path_end path] pins]]
  set index [lsearch -exact $pins $start]
  if {$index > 0 && ![$start is_top_level_port]
      && [[lindex $pins [expr {$index - 1}]] instance] == [$start instance]} {
    incr index -1
  }
  return [lrange $pins $index end]
}

# Count the cells between the launching and capturing elements of a path
proc path_depth {pins} {
  set instances {}
  foreach pin $pins {
    if {![$pin is_top_level_port]} {
      set name [get_full_name [$pin instance]]
      if {[lsearch -exact $instances $name] < 0} {
        lappend instances $name
      }
    }
  }
  set depth [llength $instances]
  if {![[lindex $pins 0] is_top_level_port]} {
    incr depth -1
  }
  if {![[lindex $pins end] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

# Summarize the worst path of a group, past the ideal clock network
proc summarize {group} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 1 -path_group $group]
  if {[llength $path_ends] == 0} {
    puts "path $group none"
    return
  }
  set path_end [lindex $path_ends 0]
  set slack [$path_end slack]
  set pins [data_pins $path_end]

  puts [format "path %s slack_ps %.1f depth %d" $group [expr {$slack * 1e12}] [path_depth $pins]]
  puts "  start [describe [lindex $pins 0]]"
  puts "  end [describe [lindex $pins end]]"
}

# Summarize the worst path from rst_n
# A unit with the port and no timed path from it prints untimed, which fails
# the summary check, because its reset paths were not timed.
proc summarize_reset {ports} {
  if {[llength $ports] == 0} {
    puts "path rst_n none"
    return
  }
  if {[llength [find_timing_paths -path_delay max -from $ports]] == 0} {
    puts "path rst_n untimed"
    return
  }
  summarize rst_n
}

# Summarize the worst path through each pin pattern of MW_THROUGH
proc summarize_through {pattern} {
  set pins [through_objects $pattern]
  if {[llength $pins] == 0} {
    puts "through $pattern no such pin or net"
    return
  }
  set path_ends [find_timing_paths -path_delay max -through $pins -sort_by_slack]
  if {[llength $path_ends] == 0} {
    puts "through $pattern no path"
    return
  }
  set path_end [lindex $path_ends 0]
  set path_pins [data_pins $path_end]
  puts [format "through %s slack_ps %.1f" $pattern [expr {[$path_end slack] * 1e12}]]
  puts "  start [describe [lindex $path_pins 0]]"
  puts "  end [describe [lindex $path_pins end]]"
}

# Tell whether a pin lies inside an instance, in a hierarchical netlist or in
# a flattened one, whose names join the levels with a dot
proc inside {pin instance} {
  set name [get_full_name $pin]
  foreach separator {/ .} {
    set prefix "$instance$separator"
    if {[string equal -length [string length $prefix] $prefix $name]} {
      return 1
    }
  }
  return 0
}

# Collect the launching and capturing pins of the flops and macros
proc collect_ends {} {
  global launch_pins capture_pins
  set launch_pins [all_registers -edge_triggered -clock_pins]
  set capture_pins [all_registers -edge_triggered -data_pins]
  foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *] {
    foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
      if {[get_property $pin lib_pin_name] eq "clk"} {
        lappend launch_pins $pin
      } else {
        lappend capture_pins $pin
      }
    }
  }
}

# Summarize the worst path from the flops and macros of one instance to those
# of another, or of the same one. A flattened netlist keeps few nets of the
# unit ports, so these paths stand in for a path through a unit port.
proc summarize_between {pair} {
  global launch_pins capture_pins
  set names [split $pair :]
  if {[llength $names] != 2 || [lindex $names 0] eq "" || [lindex $names 1] eq ""} {
    puts "between $pair is not a pair of instances"
    return
  }
  lassign $names from to
  set starts {}
  foreach pin $launch_pins {
    if {[inside $pin $from]} {
      lappend starts $pin
    }
  }
  set ends {}
  foreach pin $capture_pins {
    if {[inside $pin $to]} {
      lappend ends $pin
    }
  }
  if {[llength $starts] == 0 || [llength $ends] == 0} {
    puts "between $from $to no flop or macro"
    return
  }
  set path_ends [find_timing_paths -path_delay max -from $starts -to $ends -sort_by_slack]
  if {[llength $path_ends] == 0} {
    puts "between $from $to no path"
    return
  }
  set path_end [lindex $path_ends 0]
  set pins [data_pins $path_end]
  puts [format "between %s %s slack_ps %.1f depth %d" $from $to \
    [expr {[$path_end slack] * 1e12}] [path_depth $pins]]
  puts "  start [describe [lindex $pins 0]]"
  puts "  end [describe [lindex $pins end]]"
}

# Summarize the worst clock gating check
# A gate whose enable has no timed path counts as a failure, because its
# check was not made.
proc summarize_gates {pins} {
  if {[llength $pins] == 0} {
    puts "gating none"
    return
  }
  set unconstrained 0
  foreach pin $pins {
    if {[llength [find_timing_paths -path_delay max -to $pin]] == 0} {
      incr unconstrained
    }
  }
  set path_end [lindex [find_timing_paths -path_delay max -to $pins -sort_by_slack] 0]
  set path_pins [data_pins $path_end]
  puts [format "gating gates %d unconstrained %d slack_ps %.1f" [llength $pins] \
    $unconstrained [expr {[$path_end slack] * 1e12}]]
  puts "  start [describe [lindex $path_pins 0]]"
  puts "  end [describe [lindex $path_pins end]]"
}

# Count leaf cells and macros, in total and per instance of the first two
# levels of hierarchy
set cells 0
set macros 0
array set level_cells {}
foreach cell [get_cells -hierarchical *] {
  if {[$cell is_leaf]} {
    incr cells
    if {[string match fake* [[$cell cell] name]]} {
      incr macros
    }
    set path [split [get_full_name $cell] /]
    foreach depth {1 2} {
      if {[llength $path] > $depth} {
        incr level_cells([join [lrange $path 0 [expr {$depth - 1}]] /])
      }
    }
  }
}

puts "summary $::env(MW_DESIGN)"
puts [format "cells %d macros %d" $cells $macros]
puts [format "wns_ps %.1f" [expr {min(0.0, [sta::worst_slack_cmd max]) * 1e12}]]
puts [format "tns_ps %.1f" [expr {[sta::total_negative_slack_cmd max] * 1e12}]]
foreach group {clk input output} {
  summarize $group
}
summarize_reset $reset_ports
summarize_gates $gate_pins
if {[info exists ::env(MW_THROUGH)]} {
  foreach pattern $::env(MW_THROUGH) {
    summarize_through $pattern
  }
}
if {[info exists ::env(MW_BETWEEN)] && [llength $::env(MW_BETWEEN)] > 0} {
  collect_ends
  foreach pair $::env(MW_BETWEEN) {
    summarize_between $pair
  }
}

# List the instances that hold at least 1% of the cells
puts "breakdown instances with 1% of the cells or more"
set threshold [expr {$cells / 100}]
foreach name [lsort [array names level_cells]] {
  if {$level_cells($name) >= $threshold} {
    puts [format "  %-48s %8d" $name $level_cells($name)]
  }
}
