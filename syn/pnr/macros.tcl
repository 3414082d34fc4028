# every SRAM pin is on Metal2 along one long edge and Metal1 to Metal4 are
# blocked over a macro, so every pin edge faces a channel of standard cells; a
# block with one macro is left to rtl_macro_placer

# name, width and height of the SRAM macros of the block, or of its other
# block instances (hardened children), sorted by instance name
proc block_instances {block srams} {
  set dbu [$block getDbUnitsPerMicron]
  set found {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && [string match RM_IHPSG13_* [$master getName]] == $srams} {
      lappend found [list [$inst getName] \
        [expr {double([$master getWidth]) / $dbu}] \
        [expr {double([$master getHeight]) / $dbu}]]
    }
  }
  return [lsort -index 0 $found]
}

# columns at the left and right core edges, paired back to back, nothing
# routing over a macro
proc place_columns {block macros core halo_x halo_y grid min_channel} {
  lassign $core core_lx core_ly core_ux core_uy

  # one column, or two with a middle channel for the vertical routes
  set max_width 0.0
  foreach macro $macros {
    set max_width [expr {max($max_width, [lindex $macro 1])}]
  }
  set columns 1
  if {2 * ($max_width + 2 * $halo_x) + $min_channel <= $core_ux - $core_lx} {
    set columns 2
  }
  set per_column [expr {([llength $macros] + $columns - 1) / $columns}]

  # bands of each column from the bottom: one macro with its pins up,
  # back-to-back pairs, one macro with its pins down
  set column_bands {}
  for {set column 0} {$column < $columns} {incr column} {
    set members [lrange $macros [expr {$column * $per_column}] \
      [expr {($column + 1) * $per_column - 1}]]
    set count [llength $members]
    set bands [list [list [list [lindex $members 0] MX]]]
    set index 1
    while {$index < $count - 1} {
      if {$index + 1 < $count - 1} {
        lappend bands [list [list [lindex $members $index] R0] \
          [list [lindex $members [expr {$index + 1}]] MX]]
        incr index 2
      } else {
        lappend bands [list [list [lindex $members $index] R0]]
        incr index
      }
    }
    if {$count > 1} {
      lappend bands [list [list [lindex $members end] R0]]
    }
    lappend column_bands $bands
  }

  # rows: the bottom bands, the inner bands of the two columns taken in turn so
  # that no height is walled off in both columns, then the top bands
  set bottom {}
  set top {}
  set inner {}
  for {set column 0} {$column < $columns} {incr column} {
    set bands [lindex $column_bands $column]
    lappend bottom [list $column [lindex $bands 0]]
    if {[llength $bands] > 1} {
      lappend top [list $column [lindex $bands end]]
    }
    set index 0
    foreach band [lrange $bands 1 end-1] {
      lappend inner [list [expr {$index * $columns + $column}] $column $band]
      incr index
    }
  }
  set rows [list $bottom]
  foreach entry [lsort -integer -index 0 $inner] {
    lappend rows [list [lrange $entry 1 2]]
  }
  if {[llength $top] > 0} {
    lappend rows $top
  }

  set heights {}
  foreach row $rows {
    set row_height 0.0
    foreach item $row {
      set band [lindex $item 1]
      set height [expr {2 * $halo_y * ([llength $band] - 1)}]
      foreach entry $band {
        set height [expr {$height + [lindex $entry 0 2]}]
      }
      set row_height [expr {max($row_height, $height)}]
    }
    lappend heights $row_height
  }

  # equal gaps in one column; with two, the outer gaps of each column match
  # the gap in front of its smallest inner band
  set span [expr {$core_uy - $core_ly - 2 * $halo_y}]
  set free $span
  foreach height $heights {
    set free [expr {$free - $height}]
  }
  set count [expr {[llength $rows] - 1}]
  set gaps {}
  if {$columns == 1 || $count < 3} {
    for {set index 0} {$index < $count} {incr index} {
      lappend gaps [expr {$free / max($count, 1)}]
    }
  } else {
    set smallest [tcl::mathfunc::min {*}[lrange $heights 1 end-1]]
    set inner_gap [expr {($free - 2 * $smallest) / ($count + 2)}]
    set outer_gap [expr {2 * $inner_gap + $smallest}]
    lappend gaps $outer_gap
    for {set index 2} {$index < $count} {incr index} {
      lappend gaps $inner_gap
    }
    lappend gaps $outer_gap
  }

  set y [expr {$core_ly + $halo_y}]
  set last_top {}
  set last_row [expr {[llength $rows] - 1}]
  set row_index 0
  foreach row $rows row_height $heights gap [concat $gaps 0] {
    foreach item $row {
      lassign $item column band
      set band_y $y
      if {$row_index == $last_row && $last_row > 0} {
        set band_y [expr {$y + $row_height}]
        foreach entry $band {
          set band_y [expr {$band_y - [lindex $entry 0 2] - 2 * $halo_y}]
        }
        set band_y [expr {$band_y + 2 * $halo_y}]
      }
      if {[dict exists $last_top $column]} {
        set channel [expr {$band_y - [dict get $last_top $column]}]
        if {$channel < $min_channel} {
          error "macros.tcl: a channel of [format %.1f $channel] um, less\
            than $min_channel um, in front of a macro pin edge"
        }
      }
      foreach entry $band {
        lassign [lindex $entry 0] name width height
        if {$column == 0} {
          set x [expr {$core_lx + $halo_x}]
        } else {
          set x [expr {$core_ux - $halo_x - $width}]
        }
        set x [expr {round($x / $grid) * $grid}]
        set band_y [expr {round($band_y / $grid) * $grid}]
        place_macro -macro_name $name -location [list $x $band_y] \
          -orientation [lindex $entry 1]
        [$block findInst $name] setPlacementStatus FIRM
        dict set last_top $column [expr {$band_y + $height}]
        set band_y [expr {$band_y + $height + 2 * $halo_y}]
      }
    }
    set y [expr {$y + $row_height + $gap}]
    incr row_index
  }
}

# bands of macros turned upright along the bottom and top core edges, so that a
# macro walls off vertical routes over its short side only and horizontal
# routes cross it on Metal5
proc place_bands {block macros core halo_x halo_y grid min_channel} {
  lassign $core core_lx core_ly core_ux core_uy
  set dbu [$block getDbUnitsPerMicron]

  # the same column of the RAMs of one generate loop face one channel, so that
  # the logic that joins their bits stays in it
  set keyed {}
  foreach macro $macros {
    set name [lindex $macro 0]
    set ram [string range $name 0 [expr {[string first .g_macro $name] - 1}]]
    regsub -all {\\?\[[0-9]+\\?\]} $ram {} ram
    set column 0
    regexp {g_column\\?\[([0-9]+)} $name -> column
    lappend keyed [list $ram $column $name $macro]
  }
  set macros {}
  foreach entry [lsort -index 0 [lsort -integer -index 1 [lsort -index 2 $keyed]]] {
    lappend macros [lindex $entry 3]
  }
  set half [expr {([llength $macros] + 1) / 2}]
  set bands [list bottom [lrange $macros 0 [expr {$half - 1}]] \
    top [lrange $macros $half end]]
  set orientations {bottom {right R90 left MXR90} top {right MYR90 left R270}}

  set bottom_top $core_ly
  set top_bottom $core_uy
  foreach {side members} $bands {
    set count [llength $members]
    if {$count == 0} {
      continue
    }

    # groups from the left: one macro with its pins right, back-to-back pairs,
    # one macro with its pins left
    set groups [list [list [list [lindex $members 0] right]]]
    set index 1
    while {$index < $count - 1} {
      if {$index + 1 < $count - 1} {
        lappend groups [list [list [lindex $members $index] left] \
          [list [lindex $members [expr {$index + 1}]] right]]
        incr index 2
      } else {
        lappend groups [list [list [lindex $members $index] left]]
        incr index
      }
    }
    if {$count > 1} {
      lappend groups [list [list [lindex $members end] left]]
    }

    # equal channels between the groups
    set used 0.0
    foreach group $groups {
      set used [expr {$used + 2 * $halo_x * ([llength $group] - 1)}]
      foreach entry $group {
        set used [expr {$used + [lindex $entry 0 2]}]
      }
    }
    set gap 0.0
    if {[llength $groups] > 1} {
      set gap [expr {($core_ux - $core_lx - 2 * $halo_x - $used) \
        / ([llength $groups] - 1)}]
      if {$gap < $min_channel} {
        error "macros.tcl: a channel of [format %.1f $gap] um, less than\
          $min_channel um, in front of a macro pin edge"
      }
    }

    set x [expr {$core_lx + $halo_x}]
    foreach group $groups {
      foreach entry $group {
        lassign [lindex $entry 0] name width height
        if {$side eq "bottom"} {
          set y [expr {$core_ly + $halo_y}]
          set bottom_top [expr {max($bottom_top, $y + $width)}]
        } else {
          set y [expr {$core_uy - $halo_y - $width}]
          set top_bottom [expr {min($top_bottom, $y)}]
        }
        set x [expr {round($x / $grid) * $grid}]
        set y [expr {round($y / $grid) * $grid}]

        # placed through the database, because place_macro checks the core
        # bounds with the outline before the turn
        set inst [$block findInst $name]
        $inst setOrient [dict get $orientations $side [lindex $entry 1]]
        $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
        $inst setPlacementStatus FIRM

        # the detailed placer takes the outline of a fixed macro before its
        # turn, so that outline is kept free of cells
        set box [$inst getBBox]
        set master [$inst getMaster]
        set limit [$block getCoreArea]
        odb::dbBlockage_create $block [$box xMin] [$box yMin] \
          [expr {min([$box xMin] + [$master getWidth], [$limit xMax])}] \
          [expr {min([$box yMin] + [$master getHeight], [$limit yMax])}]
        set x [expr {$x + $height + 2 * $halo_x}]
      }
      set x [expr {$x - 2 * $halo_x + $gap}]
    }
  }

  set middle [expr {$top_bottom - $bottom_top}]
  if {$middle < $min_channel} {
    error "macros.tcl: [format %.1f $middle] um between the bottom and top\
      bands, less than $min_channel um"
  }
}

# one row of macros along the bottom core edge with their pins up, and the
# hardened children side by side along the top edge, for a parent whose
# children are too large to stand between macro columns
proc place_row {block macros core halo_x halo_y grid min_channel} {
  lassign $core core_lx core_ly core_ux core_uy
  set children [block_instances $block 0]

  # equal gaps between the macros, and between the children
  set row_top $core_ly
  foreach {members side} [list $macros bottom $children top] {
    set count [llength $members]
    if {$count == 0} {
      continue
    }
    set used [expr {2 * $halo_x * $count}]
    foreach member $members {
      set used [expr {$used + [lindex $member 1]}]
    }
    set free [expr {$core_ux - $core_lx - $used}]
    if {$free < 0} {
      error "macros.tcl: the $side row is [format %.1f [expr {-$free}]] um\
        wider than the core"
    }
    set gap [expr {$count > 1 ? $free / ($count - 1) : 0.0}]
    set x [expr {$core_lx + $halo_x}]
    foreach member $members {
      lassign $member name width height
      if {$side eq "bottom"} {
        set y [expr {$core_ly + $halo_y}]
        set orientation MX
        set row_top [expr {max($row_top, $y + $height)}]
      } else {
        set y [expr {$core_uy - $halo_y - $height}]
        set orientation R0
        set channel [expr {$y - $halo_y - $row_top}]
        if {$channel < $min_channel} {
          error "macros.tcl: a channel of [format %.1f $channel] um, less\
            than $min_channel um, in front of a macro pin edge"
        }
      }
      set x [expr {round($x / $grid) * $grid}]
      set y [expr {round($y / $grid) * $grid}]
      place_macro -macro_name $name -location [list $x $y] -orientation $orientation
      [$block findInst $name] setPlacementStatus FIRM
      set x [expr {$x + $width + 2 * $halo_x + $gap}]
    }
  }
}

proc place_sram_macros {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set grid [expr {double([[ord::get_db_tech] getManufacturingGrid]) / $dbu}]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set min_channel 200.0

  set macros [block_instances $block 1]
  if {[llength $macros] < 2} {
    return
  }

  set core [$block getCoreArea]
  set core_lx [expr {double([$core xMin]) / $dbu}]
  set core_ly [expr {double([$core yMin]) / $dbu}]
  set core_ux [expr {double([$core xMax]) / $dbu}]
  set core_uy [expr {double([$core yMax]) / $dbu}]

  set core_box [list $core_lx $core_ly $core_ux $core_uy]
  set arrangement $::env(PNR_MACRO_PLACEMENT)
  if {$arrangement eq "columns"} {
    place_columns $block $macros $core_box $halo_x $halo_y $grid $min_channel
  } elseif {$arrangement eq "bands"} {
    place_bands $block $macros $core_box $halo_x $halo_y $grid $min_channel
  } elseif {$arrangement eq "row"} {
    place_row $block $macros $core_box $halo_x $halo_y $grid $min_channel
  } else {
    error "macros.tcl: unknown macro placement '$arrangement', expected\
      columns, bands or row"
  }

  # no pins on the die edge behind a macro, because their routes would have to
  # cross it; the exclusions are kept in the database for place_pins
  set die [$block getDieArea]
  set die_x [expr {double([$die xMax]) / $dbu}]
  set die_y [expr {double([$die yMax]) / $dbu}]
  set reach [expr {$core_lx + 2 * $halo_x}]
  foreach macro $macros {
    set box [[$block findInst [lindex $macro 0]] getBBox]
    set lx [expr {double([$box xMin]) / $dbu - $halo_x}]
    set ly [expr {double([$box yMin]) / $dbu - $halo_y}]
    set ux [expr {double([$box xMax]) / $dbu + $halo_x}]
    set uy [expr {double([$box yMax]) / $dbu + $halo_y}]
    set x_span [format "%.2f-%.2f" [expr {$lx < $reach ? 0 : $lx}] \
      [expr {$ux > $die_x - $reach ? $die_x : $ux}]]
    set y_span [format "%.2f-%.2f" [expr {$ly < $reach ? 0 : $ly}] \
      [expr {$uy > $die_y - $reach ? $die_y : $uy}]]
    if {$lx < $reach} {
      exclude_io_pin_region -region left:$y_span
    }
    if {$ux > $die_x - $reach} {
      exclude_io_pin_region -region right:$y_span
    }
    if {$ly < $reach} {
      exclude_io_pin_region -region bottom:$x_span
    }
    if {$uy > $die_y - $reach} {
      exclude_io_pin_region -region top:$x_span
    }
  }
}

place_sram_macros
