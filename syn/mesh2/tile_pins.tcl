# Mesh pins of a tile, each at a fixed place facing its partner in the neighbour

# Synthesis packs each four-entry port array into one bus with entry 0
# (north) in the most significant slice, so bit k of direction d is bit
# (3 - d) * width + k. Every kind has the same outline and the same port
# widths, so the places below are the same in every kind. An output on one
# edge sits at exactly the place of its partner input on the facing edge of
# the neighbour: o_req_link east bit k faces i_req_link west bit k.

array set ::cz_pins {
  pitch_tracks 4
  corner_margin 8.0
  directions {north east south west}
  edges {north top east right south bottom west left}
  layers {top M5 bottom M5 left M4 right M4}
}

# Port widths, one slice of a four-entry array or a whole port
proc cz_width {name slices} {
  global cz_widths
  if {![info exists cz_widths($name)]} {
    set count 0
    foreach port [get_ports -quiet "${name}*"] {
      if {[regexp {^(.*)\[[0-9]+\]$} [get_full_name $port] -> base] && $base eq $name} {
        incr count
      }
    }
    if {$count == 0 || $count % $slices != 0} {
      error "tile_pins.tcl: port $name has $count bits, not $slices equal slices"
    }
    set cz_widths($name) $count
  }
  expr {$cz_widths($name) / $slices}
}

proc cz_bit {name direction bit} {
  global cz_pins
  set width [cz_width $name 4]
  set index [expr {(3 - [lsearch $cz_pins(directions) $direction]) * $width + $bit}]
  return "$name\[$index\]"
}

# First track and track step of a layer across its direction, in database
# units
proc cz_tracks {layer axis} {
  set grid [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer]]
  if {$axis eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  if {[llength $lines] < 2} {
    error "tile_pins.tcl: $layer has no tracks along $axis"
  }
  list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]
}

proc cz_snap {position tracks} {
  lassign $tracks origin step
  expr {$origin + round(double($position - $origin) / $step) * $step}
}

proc cz_place {name edge position} {
  global cz_pins
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set die [$block getDieArea]
  switch $edge {
    top {set location [list $position [$die yMax]]}
    bottom {set location [list $position [$die yMin]]}
    left {set location [list [$die xMin] $position]}
    right {set location [list [$die xMax] $position]}
  }
  set microns [list [expr {double([lindex $location 0]) / $dbu}] [expr {double([lindex $location 1]) / $dbu}]]
  place_pin -pin_name $name -layer [dict get $cz_pins(layers) $edge] -location $microns -force_to_die_boundary
}

# Facing pairs of one axis
# Each pair holds the pin on the edge of the first direction and its
# partner on the edge of the second.
proc cz_link_pairs {first second} {
  set pairs {}
  foreach net {req rsp} {
    foreach kind {link credit} {
      set width [cz_width i_${net}_$kind 4]
      for {set bit 0} {$bit < $width} {incr bit} {
        lappend pairs [list [cz_bit o_${net}_$kind $first $bit] [cz_bit i_${net}_$kind $second $bit]]
      }
      for {set bit 0} {$bit < $width} {incr bit} {
        lappend pairs [list [cz_bit i_${net}_$kind $first $bit] [cz_bit o_${net}_$kind $second $bit]]
      }
    }
  }
  return $pairs
}

proc cz_place_tile_pins {} {
  global cz_pins
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set die [$block getDieArea]
  set margin [expr {round($cz_pins(corner_margin) * $dbu)}]

  # Links and credits, centred on each edge
  # East and west pairs run up the edge, south and north ones along it.
  foreach {first second axis low high} [list east west y [$die yMin] [$die yMax] \
      south north x [$die xMin] [$die xMax]] {
    set first_edge [dict get $cz_pins(edges) $first]
    set second_edge [dict get $cz_pins(edges) $second]
    set tracks [cz_tracks [dict get $cz_pins(layers) $first_edge] $axis]
    set pitch [expr {$cz_pins(pitch_tracks) * [lindex $tracks 1]}]
    set pairs [cz_link_pairs $first $second]
    set position [cz_snap [expr {($low + $high - [llength $pairs] * $pitch) / 2}] $tracks]
    foreach pair $pairs {
      cz_place [lindex $pair 0] $first_edge $position
      cz_place [lindex $pair 1] $second_edge $position
      incr position $pitch
    }
    puts "tile_pins: [llength $pairs] facing pairs on the $first and $second edges"
  }

  # Reach vectors
  # o_reach is one port that feeds all four neighbours, and a port has one
  # pin, so it can face only one of them. It sits at the east end of the
  # south edge, exactly facing i_nbr_reach north of the tile below. The
  # east and west inputs sit at the south ends of their edges, one channel
  # from the west neighbour's o_reach, and the south input beside o_reach.
  # The reach vectors from the east and south neighbours go round one tile
  # in the top, which times them.
  set width [cz_width o_reach 1]
  set tracks [cz_tracks M5 x]
  set pitch [expr {$cz_pins(pitch_tracks) * [lindex $tracks 1]}]
  set position [cz_snap [expr {[$die xMax] - $margin}] $tracks]
  for {set bit 0} {$bit < $width} {incr bit} {
    cz_place "o_reach\[$bit\]" bottom $position
    cz_place [cz_bit i_nbr_reach north $bit] top $position
    incr position -$pitch
  }
  for {set bit 0} {$bit < $width} {incr bit} {
    cz_place [cz_bit i_nbr_reach south $bit] bottom $position
    incr position -$pitch
  }
  set tracks [cz_tracks M4 y]
  set pitch [expr {$cz_pins(pitch_tracks) * [lindex $tracks 1]}]
  set position [cz_snap [expr {[$die yMin] + $margin}] $tracks]
  for {set bit 0} {$bit < $width} {incr bit} {
    cz_place [cz_bit i_nbr_reach east $bit] right $position
    cz_place [cz_bit i_nbr_reach west $bit] left $position
    incr position $pitch
  }
  puts "tile_pins: o_reach and the four slices of i_nbr_reach placed"
}

cz_place_tile_pins
