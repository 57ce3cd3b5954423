# Layout hook after the clock tree: port delays follow each corner's tree

# One port budget of the constraints, as the delay commands give it
proc cz_record_budget {direction args} {
  global cz_budgets
  if {[llength $args] != 5 || [lindex $args 0] ni {-max -min} || [lindex $args 2] ne "-clock"} {
    error "pnr_ports.tcl: set_${direction}_delay [lrange $args 0 end-1] on\
      [llength [lindex $args end]] ports is not of the form -max|-min DELAY -clock CLOCK PORTS"
  }
  lassign $args option delay - clock ports
  set check [string range $option 1 end]
  set group [list $direction $ports]
  if {[dict exists $cz_budgets $group $check]} {
    error "pnr_ports.tcl: two -$check $direction delays on the same ports"
  }
  dict set cz_budgets $group $check $delay
  dict set cz_budgets $group clock $clock
}

proc cz_ignore {args} {}

# Port budgets of the constraints, one entry per group of ports
# The constraints run in an interpreter of their own, so that each group
# keeps the ports that the constraints chose for it. There the port and clock
# queries answer from the design, the two delay commands only record what
# they are given, and the other commands do nothing. A command in neither
# list stops the hook.
proc cz_read_budgets {sdc} {
  global cz_budgets
  set cz_budgets {}
  set reader [interp create]
  foreach command {get_ports get_clocks all_inputs all_outputs delete_from_list
      get_full_name get_name get_property} {
    interp alias $reader $command {} $command
  }
  foreach command {create_clock set_clock_uncertainty set_false_path set_driving_cell set_load} {
    interp alias $reader $command {} cz_ignore
  }
  interp alias $reader set_input_delay {} cz_record_budget input
  interp alias $reader set_output_delay {} cz_record_budget output
  try {
    $reader eval [list source $sdc]
  } finally {
    interp delete $reader
  }
  return $cz_budgets
}

proc cz_rebase_port_delays {sdc} {
  # Real and virtual clock
  set real {}
  set virtual {}
  foreach clock [all_clocks] {
    if {[get_property $clock is_virtual]} {
      lappend virtual [get_name $clock]
    } else {
      lappend real [get_name $clock]
    }
  }
  if {[llength $real] != 1 || [llength $virtual] != 1} {
    error "pnr_ports.tcl: wants one real and one virtual clock, found '$real' and '$virtual'"
  }
  set port_clock [lindex $virtual 0]
  set_propagated_clock [get_clocks $real]

  # Every data port in exactly one group, with both budgets on the port clock
  set budgets [cz_read_budgets $sdc]
  set grouped {}
  dict for {group budget} $budgets {
    lassign $group direction ports
    foreach check {max min} {
      if {![dict exists $budget $check]} {
        error "pnr_ports.tcl: a group of [llength $ports] ${direction}s has no -$check delay in $sdc"
      }
    }
    if {[dict get $budget clock] ne $port_clock} {
      error "pnr_ports.tcl: a group of [llength $ports] ${direction}s counts from\
        [dict get $budget clock], not from $port_clock"
    }
    foreach port $ports {
      set name [get_full_name $port]
      if {[dict exists $grouped $name]} {
        error "pnr_ports.tcl: port $name is in two groups of $sdc"
      }
      dict set grouped $name $direction
    }
  }
  foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $ports {
      set name [get_full_name $port]
      if {![dict exists $grouped $name] || [dict get $grouped $name] ne $direction} {
        error "pnr_ports.tcl: $direction $name has no budget in $sdc"
      }
    }
  }

  # Earliest and latest clock arrival among the registers
  # A laid-out block of the design (PORT_REF_SKIP_CELLS, master name
  # patterns) counts as a register here, but its clock pin sits ahead of
  # the block's own tree, so it is left out. In the mesh top it would put
  # the early end of the window at a tile's pin, about 500 ps before any
  # register that it stands for.
  set skip {}
  if {[info exists ::env(PORT_REF_SKIP_CELLS)]} {
    set skip $::env(PORT_REF_SKIP_CELLS)
  }
  set early_pin ""
  set late_pin ""
  foreach pin [all_registers -clock_pins] {
    set cell [get_property [get_property $pin instance] ref_name]
    set skipped 0
    foreach pattern $skip {
      if {[string match $pattern $cell]} {
        set skipped 1
      }
    }
    if {$skipped} {
      continue
    }
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if {$early_pin eq "" || $early < $early_time} {
      set early_pin $pin
      set early_time $early
    }
    if {$late_pin eq "" || $late > $late_time} {
      set late_pin $pin
      set late_time $late
    }
  }
  if {$early_pin eq ""} {
    error "pnr_ports.tcl: no register clock pins"
  }
  puts [format "pnr_ports: earliest register clock %s at %.1f ps, latest %s at %.1f ps" \
    [get_full_name $early_pin] $early_time [get_full_name $late_pin] $late_time]

  # Same budgets, new reference
  # The layout times both corners in one mode, so the virtual clock can hold
  # only one latency window for both trees (280 to 510 ps on the tile). At
  # the fast corner that window put every port bit about 200 ps short of
  # hold, and repair buffered them all. A delay counted from a register's
  # clock pin follows that pin at each corner, as sign-off's window per
  # corner does. Inputs launch at the earliest register for hold and at the
  # latest for setup, and outputs are captured the other way round.
  unset_input_delay -clock $port_clock [all_inputs -no_clocks]
  unset_output_delay -clock $port_clock [all_outputs]
  set clock [get_clocks $real]
  dict for {group budget} $budgets {
    lassign $group direction ports
    set max [dict get $budget max]
    set min [dict get $budget min]
    if {$direction eq "input"} {
      set_input_delay -max $max -clock $clock -reference_pin $late_pin $ports
      set_input_delay -min $min -clock $clock -reference_pin $early_pin -add_delay $ports
    } else {
      set_output_delay -max $max -clock $clock -reference_pin $early_pin $ports
      set_output_delay -min $min -clock $clock -reference_pin $late_pin -add_delay $ports
    }
    puts "pnr_ports: [llength $ports] ${direction}s at $max ps maximum, $min ps minimum"
  }
}

# The flow drops SDC_FILE before the clock tree, so the constraints are
# found beside this script
cz_rebase_port_delays [file join [file dirname [info script]] cz.sdc]
