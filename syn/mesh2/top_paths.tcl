# Worst paths between the tiles of the mesh top, by group of mesh ports

proc cz_tile_pins {tiles name} {
  set pins {}
  foreach tile $tiles {
    foreach pin [get_pins -of_objects $tile] {
      regsub {\[[0-9]+\]$} [get_property $pin lib_pin_name] {} port
      if {$port eq $name} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# Worst path of one selection as slack, start pin and end pin. The selection
# is a list of find_timing_paths options.
proc cz_worst {check selection} {
  set paths [find_timing_paths -path_delay $check {*}$selection -sort_by_slack -group_path_count 1]
  if {[llength $paths] == 0} {
    return {}
  }
  set path [lindex $paths 0]
  return [list [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

proc cz_report_tile_paths {corner report} {
  # Tiles and their pins
  set tiles {}
  foreach cell [get_cells *] {
    if {[string match cz_tile__* [get_property $cell ref_name]]} {
      lappend tiles $cell
    }
  }
  if {[llength $tiles] == 0} {
    error "top_paths.tcl: no tile macro (cz_tile__*) in [current_design]"
  }

  # Mesh groups
  # A group runs from its output port on one tile to the facing input port on
  # the next. Starting at the tiles keeps out a fabric input that might reach
  # a tile output through the tile's own logic.
  set mesh_groups {
    req_link   o_req_link   i_req_link
    rsp_link   o_rsp_link   i_rsp_link
    req_credit o_req_credit i_req_credit
    rsp_credit o_rsp_credit i_rsp_credit
    reach      o_reach      i_nbr_reach
  }
  set lines {}
  set worst_tile [dict create max {} min {}]
  foreach {group output input} $mesh_groups {
    set outputs [cz_tile_pins $tiles $output]
    set inputs [cz_tile_pins $tiles $input]
    if {[llength $outputs] == 0 || [llength $inputs] == 0} {
      error "top_paths.tcl: the tiles have no $output or no $input pins"
    }
    foreach check {max min} {
      set worst [cz_worst $check [list -from $tiles -through $outputs -to $inputs]]
      if {$worst eq {}} {
        error "top_paths.tcl: no $check path from $output to $input"
      }
      lappend lines [list $group $check {*}$worst]
      set previous [dict get $worst_tile $check]
      if {$previous eq {} || [lindex $worst 0] < [lindex $previous 0]} {
        dict set worst_tile $check [list [lindex $worst 0] $group]
      }
    }
  }

  # Any tile pin to any other tile pin, which should give no worse path than
  # the mesh groups
  set tile_outputs {}
  set tile_inputs {}
  foreach tile $tiles {
    foreach pin [get_pins -of_objects $tile] {
      if {[get_property $pin direction] eq "output"} {
        lappend tile_outputs $pin
      } elseif {[get_property $pin lib_pin_name] ne "i_clk"} {
        lappend tile_inputs $pin
      }
    }
  }
  foreach check {max min} {
    lappend lines [list tile_any $check {*}[cz_worst $check [list -from $tiles -through $tile_outputs -to $tile_inputs]]]
  }

  # Paths at the fabric's own ports and registers, kept apart from the above
  set top_registers {}
  foreach cell [all_registers -cells] {
    if {![string match cz_tile__* [get_property $cell ref_name]]} {
      lappend top_registers $cell
    }
  }
  set other_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_name $port] ne "i_rst_n"} {
      lappend other_inputs $port
    }
  }
  set boundary [list \
    from_rst_n [list -from [get_ports i_rst_n]] \
    from_inputs [list -from $other_inputs] \
    to_outputs [list -to [all_outputs]] \
    from_top_regs [list -from $top_registers] \
    to_top_regs [list -to $top_registers] \
    all {}]
  foreach {group selection} $boundary {
    foreach check {max min} {
      lappend lines [list $group $check {*}[cz_worst $check $selection]]
    }
  }

  # Report
  set channel [open $report w]
  puts $channel "Tile to tile paths of [current_design] at $corner ([llength $tiles] tiles)"
  puts $channel ""
  puts $channel [format "%-14s %-6s %10s  %-48s %s" group check "slack (ps)" from to]
  foreach line $lines {
    lassign $line group check slack from to
    set name [expr {$check eq "max" ? "setup" : "hold"}]
    if {$slack eq ""} {
      puts $channel [format "%-14s %-6s %10s" $group $name "no path"]
    } else {
      puts $channel [format "%-14s %-6s %10.1f  %-48s %s" $group $name $slack $from $to]
    }
  }
  close $channel

  foreach check {max min} {
    lassign [dict get $worst_tile $check] slack group
    puts [format "corner %s tile paths %s: worst slack %.1f ps (%s)" $corner $check $slack $group]
  }
}

cz_report_tile_paths $::env(CORNER) [file join $::env(REPORT_DIR) tile_paths_$::env(CORNER).rpt]
