# Other tile pins keep off the stretches of edge that the mesh pins hold

# Pin placement would otherwise fill the free tracks between the mesh pins,
# and the wires of those pins in the top would have to cross the straight
# links between facing tiles.
proc cz_mesh_pin_stretches {} {
  set gap 2.0
  set margin 1.0
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set die [$block getDieArea]
  foreach edge {top bottom left right} {
    set places($edge) {}
  }
  foreach bterm [$block getBTerms] {
    foreach bpin [$bterm getBPins] {
      if {[$bpin getPlacementStatus] ni {FIRM LOCKED FIXED}} {
        continue
      }
      set box [$bpin getBBox]
      if {[$box yMax] == [$die yMax]} {
        lappend places(top) [expr {([$box xMin] + [$box xMax]) / 2}]
      } elseif {[$box yMin] == [$die yMin]} {
        lappend places(bottom) [expr {([$box xMin] + [$box xMax]) / 2}]
      } elseif {[$box xMin] == [$die xMin]} {
        lappend places(left) [expr {([$box yMin] + [$box yMax]) / 2}]
      } elseif {[$box xMax] == [$die xMax]} {
        lappend places(right) [expr {([$box yMin] + [$box yMax]) / 2}]
      }
    }
  }

  # One stretch for each run of pins closer than the gap
  set excludes {}
  foreach edge {top bottom left right} {
    set run {}
    foreach place [lsort -integer $places($edge)] {
      if {[llength $run] > 0 && $place - [lindex $run end] > $gap * $dbu} {
        lappend excludes -exclude [format "%s:%.3f-%.3f" $edge \
          [expr {double([lindex $run 0]) / $dbu - $margin}] [expr {double([lindex $run end]) / $dbu + $margin}]]
        set run {}
      }
      lappend run $place
    }
    if {[llength $run] > 0} {
      lappend excludes -exclude [format "%s:%.3f-%.3f" $edge \
        [expr {double([lindex $run 0]) / $dbu - $margin}] [expr {double([lindex $run end]) / $dbu + $margin}]]
    }
  }
  if {[llength $excludes] == 0} {
    error "tile_pin_room.tcl: no mesh pins are placed"
  }
  puts "tile_pin_room: place_pins $excludes"
  set ::env(PLACE_PINS_ARGS) [concat [expr {[info exists ::env(PLACE_PINS_ARGS)] ? $::env(PLACE_PINS_ARGS) : ""}] $excludes]
}

cz_mesh_pin_stretches
