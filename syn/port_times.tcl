# Full-block WC arrival and slack at every port of stages or units, and the
# worst path through each port
foreach lib $::env(PORT_TIMES_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PORT_TIMES_NETLIST)
link_design $::env(PORT_TIMES_TOP)
read_sdc $::env(PORT_TIMES_SDC)

# Pin properties read stale arrivals until the timing is updated once
report_worst_slack -max

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set failures 0

proc fail { message } {
  global out failures
  puts $out "fail\t$message"
  puts "FAIL port-times: $message"
  incr failures
}

proc number { value } {
  return [expr {[string is double -strict $value] ? $value : ""}]
}

# DRIVER OF A PORT NET
# The leaf output or block input on the port's net, across the hierarchy
proc net_drivers { net } {
  set drivers {}
  set iterator [$net connected_pin_iterator]
  while { [$iterator has_next] } {
    set pin [$iterator next]
    if { [$pin is_driver] && ([$pin is_leaf] || [$pin is_top_level_port]) } {
      lappend drivers $pin
    }
  }
  $iterator finish
  return $drivers
}

# PORT PINS
# A stage that synthesis kept as a module has hierarchical pins under its
# instance. A stage that it flattened into its parent is given as a list of
# port=pin pairs, each naming the parent or sibling pin on the same net with
# the same bit numbering.
proc port_pins { instance aliases } {
  set port_pins {}
  if { $instance != "" } {
    if { [llength [get_cells -quiet $instance]] != 1 } {
      fail "instance $instance not found"
      return {}
    }
    foreach pin [get_pins -quiet $instance/*] {
      set name [string range [get_full_name $pin] [expr {[string length $instance] + 1}] end]
      lappend port_pins $name $pin
    }
    return $port_pins
  }
  foreach pair $aliases {
    lassign [split $pair =] port target
    set pins [get_pins -quiet [list $target $target\[*\]]]
    if { [llength $pins] == 0 } {
      fail "no pin $target for port $port"
    }
    foreach pin $pins {
      set bit ""
      regexp {(\[[0-9]+\])$} [get_full_name $pin] -> bit
      lappend port_pins $port$bit $pin
    }
  }
  return $port_pins
}

# PATH THROUGH A BUS
# The worst path through any bit of a bus, as the stage or unit that each
# part of it lies in, with the arrival where it enters and leaves. A path
# that crosses two stage edges in one cycle shows three parts between its
# start and end.
proc path_owner { name } {
  global stage_instances
  set owner ""
  foreach {stage instance} $stage_instances {
    if { [string first "$instance/" $name] == 0 && [string length $instance] > [string length $owner] } {
      set owner $instance
      set owner_stage $stage
    }
  }
  if { $owner != "" } {
    return $owner_stage
  }
  set parts [split $name /]
  if { [llength $parts] == 1 } {
    return port
  }
  return [lindex $parts 0]
}

proc bus_path { stage bus pins } {
  global out
  set bus_pins {}
  foreach {name pin} $pins {
    if { [regsub {\[[0-9]+\]$} $name ""] == $bus } {
      lappend bus_pins $pin
    }
  }
  set ends [find_timing_paths -through $bus_pins -path_delay max -sort_by_slack \
    -group_path_count 1 -endpoint_path_count 1]
  # A bus whose pins lie on no timed path keeps its net's figures only
  if { [llength $ends] == 0 } {
    puts $out "path\t$bus\tnone"
    return
  }
  set path_end [lindex $ends 0]
  set parts {}
  set owner_before ""
  set arrival_before ""
  foreach point [get_property $path_end points] {
    set owner [path_owner [get_full_name [get_property $point pin]]]
    set arrival [format %.1f [get_property $point arrival]]
    if { $owner != $owner_before } {
      if { $owner_before != "" } {
        lappend parts "$owner_before $arrival_enter $arrival_before"
      }
      set owner_before $owner
      set arrival_enter $arrival
    }
    set arrival_before $arrival
  }
  lappend parts "$owner_before $arrival_enter $arrival_before"
  puts $out "path\t$bus\t[format %.1f [get_property $path_end slack]]\t[get_full_name [get_property $path_end startpoint]]\t[get_full_name [get_property $path_end endpoint]]\t[join $parts {, }]"
}

# PORTS
# One line per port bit. Arrival is the later of the rise and fall arrivals
# at the driver, and slack the worst of any path through the driver.
proc stage_times { stage instance aliases } {
  global out clock_sources failures
  set failures_before $failures
  set pins [port_pins $instance $aliases]
  if { [llength $pins] == 0 } {
    fail "$stage: no ports found"
  }
  array set bus_arrival {}
  array set bus_slack {}
  array set bus_bits {}
  array set bus_direction {}
  foreach {name pin} $pins {
    set direction [get_property $pin direction]
    regsub {\[[0-9]+\]$} $name "" bus
    set net [get_nets -quiet -of_objects $pin]
    if { $net == "" } {
      fail "$stage $name: no net"
      continue
    }
    set drivers [net_drivers $net]
    if { [llength $drivers] == 0 } {
      puts $out "port\t$name\t$direction\tconstant\t-\t-"
      continue
    }
    if { [llength $drivers] > 1 } {
      fail "$stage $name: [llength $drivers] drivers"
      continue
    }
    set driver [lindex $drivers 0]
    set driver_name [get_full_name $driver]
    if { [lsearch -exact $clock_sources $driver_name] >= 0 } {
      puts $out "port\t$name\t$direction\tclock\t-\t$driver_name"
      continue
    }
    set rise [number [get_property $driver arrival_max_rise]]
    set fall [number [get_property $driver arrival_max_fall]]
    set slack [get_property $driver slack_max]
    if { $rise == "" || $fall == "" } {
      fail "$stage $name: arrival at $driver_name not parsed"
      continue
    }
    set arrival [expr {max($rise, $fall)}]
    if { $slack == "INF" } {
      set slack_text unconstrained
    } elseif { [number $slack] == "" } {
      fail "$stage $name: slack at $driver_name not parsed"
      continue
    } else {
      set slack_text [format %.1f $slack]
      if { ![info exists bus_slack($bus)] || $slack < $bus_slack($bus) } {
        set bus_slack($bus) $slack
      }
    }
    puts $out "port\t$name\t$direction\t[format %.1f $arrival]\t$slack_text\t$driver_name"
    if { ![info exists bus_arrival($bus)] || $arrival > $bus_arrival($bus) } {
      set bus_arrival($bus) $arrival
    }
    incr bus_bits($bus)
    set bus_direction($bus) $direction
  }

  foreach bus [lsort [array names bus_arrival]] {
    set slack_text unconstrained
    if { [info exists bus_slack($bus)] } {
      set slack_text [format %.1f $bus_slack($bus)]
    }
    puts $out "bus\t$bus\t$bus_direction($bus)\t[format %.1f $bus_arrival($bus)]\t$slack_text\t$bus_bits($bus)"
  }
  foreach bus [lsort [array names bus_direction]] {
    bus_path $stage $bus $pins
  }
  if { $failures == $failures_before } {
    puts $out "pass\t$stage\t[expr {[llength $pins] / 2}]"
    puts "PASS port-times $stage: [expr {[llength $pins] / 2}] port bits"
  }
}

set stage_instances {}
foreach stage $::env(PORT_TIMES_STAGES) {
  if { [info exists ::env(PORT_TIMES_INSTANCE_$stage)] && $::env(PORT_TIMES_INSTANCE_$stage) != "" } {
    lappend stage_instances $stage $::env(PORT_TIMES_INSTANCE_$stage)
  }
}

foreach stage $::env(PORT_TIMES_STAGES) {
  set out [open $::env(PORT_TIMES_DIR)/port_times_$stage.txt w]
  set instance ""
  if { [info exists ::env(PORT_TIMES_INSTANCE_$stage)] } {
    set instance $::env(PORT_TIMES_INSTANCE_$stage)
  }
  set aliases ""
  if { [info exists ::env(PORT_TIMES_ALIASES_$stage)] } {
    set aliases $::env(PORT_TIMES_ALIASES_$stage)
  }
  if { $instance == "" && $aliases == "" } {
    fail "$stage: no instance or port list in the full block"
  } else {
    stage_times $stage $instance $aliases
  }
  close $out
}
