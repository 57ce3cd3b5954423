# Layout hook after macro placement: macro pin columns kept clear

# Each macro's signal pins sit in one column on M4 along a vertical edge.
# The flow placed the bridge's two fakeregfile_128x64 macros with these
# columns facing each other about 5 um apart, and detailed routing then left
# 300 to 660 spacing faults and shorts at both columns. That macro's own M4
# supply pins end 0.048 um from its edge, outside its M4 blockage, so a
# crowded pin column runs into them. Such a macro whose column faces another
# within 10 um is mirrored to face outward, where its far side is clear. The
# other kinds have faced each other and routed cleanly, so they keep their
# orientation. Every macro is then moved sideways, where its halo stays
# clear of the others, so that its pin column falls midway between two M5
# strap pairs. Pitch and offset are read from the grid script so that the
# two cannot drift apart.

proc cz_strap_geometry {} {
  set channel [open $::env(PDN_TCL) r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    if {[regexp {add_pdn_stripe\s.*-grid \{?top\}?\s.*-layer \{?M5\}?\s} $line]} {
      set values {}
      foreach key {width spacing pitch offset} {
        if {![regexp "\\-$key \\{?(\[0-9.\]+)\\}?" $line -> value]} {
          error "pnr_macros.tcl: no -$key on the M5 strap line of $::env(PDN_TCL)"
        }
        dict set values $key $value
      }
      return $values
    }
  }
  error "pnr_macros.tcl: no M5 strap of grid top in $::env(PDN_TCL)"
}

proc cz_boxes_meet {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  expr {$ax0 < $bx1 && $bx0 < $ax1 && $ay0 < $by1 && $by0 < $ay1}
}

# Left and right edge of a macro's signal pins, empty where they do not
# form one column
proc cz_pin_column {inst dbu} {
  set pin_x0 ""
  set pin_x1 ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    if {$pin_x0 eq "" || [$box xMin] < $pin_x0} {
      set pin_x0 [$box xMin]
    }
    if {$pin_x1 eq "" || [$box xMax] > $pin_x1} {
      set pin_x1 [$box xMax]
    }
  }
  if {$pin_x0 eq "" || $pin_x1 - $pin_x0 > $dbu} {
    return {}
  }
  list $pin_x0 $pin_x1
}

# Strip of the given depth in front of one vertical edge of a macro, -1
# for the left edge and 1 for the right
proc cz_corridor {inst side depth} {
  set box [$inst getBBox]
  if {$side < 0} {
    list [expr {[$box xMin] - $depth}] [$box yMin] [$box xMin] [$box yMax]
  } else {
    list [$box xMax] [$box yMin] [expr {[$box xMax] + $depth}] [$box yMax]
  }
}

proc cz_pin_side {inst column} {
  set box [$inst getBBox]
  if {[lindex $column 0] - [$box xMin] < [$box xMax] - [lindex $column 1]} {
    return -1
  }
  return 1
}

proc cz_box_of {inst} {
  set box [$inst getBBox]
  list [$box xMin] [$box yMin] [$box xMax] [$box yMax]
}

proc cz_place_macro_pins {} {
  set crowded_kinds {fakeregfile_128x64}
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set straps [cz_strap_geometry]
  set pitch [expr {round([dict get $straps pitch] * $dbu)}]
  set pair [expr {2 * [dict get $straps width] + [dict get $straps spacing]}]
  # Middle of the gap between two strap pairs, from the core's left edge.
  # The grid's offset is the centre of the first strap of a pair.
  set first [expr {[dict get $straps offset] - [dict get $straps width] / 2.0}]
  set gap_middle [expr {round(($first + ($pitch / double($dbu) + $pair) / 2.0) * $dbu)}]
  set site [[[lindex [$block getRows] 0] getSite] getWidth]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr {round($halo_x * $dbu)}]
  set halo_y [expr {round($halo_y * $dbu)}]

  # Macros and their boxes with the halo
  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros $inst
    }
  }
  # Pin columns that face each other go outward
  set depth [expr {10 * $dbu}]
  set flips {}
  foreach inst $macros {
    set column [cz_pin_column $inst $dbu]
    if {$column eq "" || [[$inst getMaster] getName] ni $crowded_kinds} {
      continue
    }
    set side [cz_pin_side $inst $column]
    set front [cz_corridor $inst $side $depth]
    set back [cz_corridor $inst [expr {-$side}] $depth]
    set facing 0
    set back_clear [expr {[lindex $back 0] >= [$core xMin] && [lindex $back 2] <= [$core xMax]}]
    foreach other $macros {
      if {$other eq $inst} {
        continue
      }
      set other_box [cz_box_of $other]
      set other_column [cz_pin_column $other $dbu]
      if {$other_column ne ""} {
        set pins [list [lindex $other_column 0] [lindex $other_box 1] [lindex $other_column 1] [lindex $other_box 3]]
        if {[cz_boxes_meet $front $pins]} {
          set facing 1
        }
      }
      if {[cz_boxes_meet $back $other_box]} {
        set back_clear 0
      }
    }
    if {$facing && $back_clear} {
      lappend flips $inst
    } elseif {$facing} {
      puts "pnr_macros: WARNING [$inst getName] faces another pin column and has no room behind it"
    }
  }
  set mirrored {R0 MY MY R0 R180 MX MX R180}
  foreach inst $flips {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    set orient [dict get $mirrored [$inst getOrient]]
    $inst setPlacementStatus PLACED
    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus $status
    puts "pnr_macros: [$inst getName] mirrored to $orient, its pins faced another column"
  }

  set boxes {}
  foreach inst $macros {
    set box [$inst getBBox]
    dict set boxes [$inst getName] [list [expr {[$box xMin] - $halo_x}] [expr {[$box yMin] - $halo_y}] \
      [expr {[$box xMax] + $halo_x}] [expr {[$box yMax] + $halo_y}]]
  }

  foreach inst $macros {
    set name [$inst getName]

    # Pin column
    set column [cz_pin_column $inst $dbu]
    if {$column eq ""} {
      puts "pnr_macros: $name has no single column of pins, left in place"
      continue
    }
    lassign $column pin_x0 pin_x1
    set edge [expr {($pin_x0 + $pin_x1) / 2}]

    # Shifts that put the edge mid-gap, nearest first
    set phase [expr {($edge - [$core xMin]) % $pitch}]
    set shift [expr {$gap_middle - $phase}]
    set shift [expr {round(double($shift) / $site) * $site}]
    set tries {}
    foreach candidate [list $shift [expr {$shift - $pitch}] [expr {$shift + $pitch}]] {
      lappend tries [list [expr {abs($candidate)}] $candidate]
    }
    set tries [lsort -integer -index 0 $tries]

    # First shift that stays in the core and clear of the other macros
    set own [dict get $boxes $name]
    set moved 0
    foreach try $tries {
      set dx [lindex $try 1]
      lassign $own x0 y0 x1 y1
      set candidate [list [expr {$x0 + $dx}] $y0 [expr {$x1 + $dx}] $y1]
      if {[lindex $candidate 0] + $halo_x < [$core xMin] || [lindex $candidate 2] - $halo_x > [$core xMax]} {
        continue
      }
      set clear 1
      dict for {other box} $boxes {
        if {$other ne $name && [cz_boxes_meet $candidate $box]} {
          set clear 0
          break
        }
      }
      if {!$clear} {
        continue
      }
      lassign [$inst getLocation] x y
      set status [$inst getPlacementStatus]
      $inst setPlacementStatus PLACED
      $inst setLocation [expr {$x + $dx}] $y
      $inst setPlacementStatus $status
      dict set boxes $name $candidate
      puts [format "pnr_macros: %s moved by %.3f um, pin edge at %.3f um" $name \
        [expr {double($dx) / $dbu}] [expr {double($edge + $dx) / $dbu}]]
      set moved 1
      break
    }
    if {!$moved} {
      puts "pnr_macros: WARNING no room to move $name clear of the straps, left in place"
    }
  }
}

# Cells keep off a strip in front of each crowded pin column, as deep as
# MACRO_PIN_KEEPOUT (um) where a design sets it, so that wires can reach
# the pins straight on M4. The blockage is soft because the end caps of the
# rows beside the macro, placed later, fall inside it and a hard one fails
# detailed placement.
proc cz_keep_pins_clear {} {
  if {![info exists ::env(MACRO_PIN_KEEPOUT)] || $::env(MACRO_PIN_KEEPOUT) eq ""} {
    return
  }
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set depth [expr {round($::env(MACRO_PIN_KEEPOUT) * $dbu)}]
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
      continue
    }
    set column [cz_pin_column $inst $dbu]
    if {$column eq ""} {
      continue
    }
    lassign [cz_corridor $inst [cz_pin_side $inst $column] $depth] x0 y0 x1 y1
    set x0 [expr {max($x0, [$core xMin])}]
    set x1 [expr {min($x1, [$core xMax])}]
    if {$x1 <= $x0} {
      continue
    }
    create_blockage -soft -region [list [expr {double($x0) / $dbu}] [expr {double($y0) / $dbu}] \
      [expr {double($x1) / $dbu}] [expr {double($y1) / $dbu}]]
    puts [format "pnr_macros: cells keep %.1f um off the pins of %s" [expr {double($x1 - $x0) / $dbu}] [$inst getName]]
  }
}

cz_place_macro_pins
cz_keep_pins_clear
