# Register-file macro placement

# Read the core and the settings
set block      [ord::get_db_block]
set dbu        [$block getDbUnitsPerMicron]
set core       [$block getCoreArea]
set core_left  [expr {[$core xMin] / double($dbu)}]
set core_low   [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top   [expr {[$core yMax] / double($dbu)}]
set channel    12.0
if {[info exists ::env(PNR_MACRO_CHANNEL)]} {
  set channel $::env(PNR_MACRO_CHANNEL)
}
set arrangement columns
if {[info exists ::env(PNR_MACRO_ARRANGEMENT)]} {
  set arrangement $::env(PNR_MACRO_ARRANGEMENT)
}
set gap        2.16
set edge       2.0

# Snap x to 0.27 um plus a multiple of 0.432 um, a site edge 18 nm right of an M5 track, because
# the columns that the router left clean in a first layout of the far store were the ones at
# that offset. Snap y to 2.16 um, where both the rows (0.27 um) and the M4 tracks (48 nm)
# repeat, because a macro between M4 tracks left every pin off the grid.
proc snap_x {x} {
  return [expr {floor(($x - 0.27) / 0.432) * 0.432 + 0.27}]
}
proc snap_y_up {y} {
  return [expr {ceil($y / 2.16 - 1e-6) * 2.16}]
}
proc snap_y_down {y} {
  return [expr {floor($y / 2.16 + 1e-6) * 2.16}]
}

# Collect the macros by name
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
puts "macros: placing [llength $macros] macros in $arrangement"
if {[llength $macros] == 0} {
  return
}
set master [[lindex $macros 0 1] getMaster]
set width  [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]
foreach entry $macros {
  set other [[lindex $entry 1] getMaster]
  if {[$other getWidth] != [$master getWidth] || [$other getHeight] != [$master getHeight]} {
    error "macros: [lindex $entry 0] differs in size from [$master getName]"
  }
}

# Place every macro in R0 with its channel on its left edge.
# Their pins lie on the left edge only, each 48 nm from an M4 power stripe of the macro. A macro
# turned or mirrored by the macro placer faced its pins into a neighbour or took hundreds of
# router violations at them.
switch -- $arrangement {
  columns {
    # Stack the macros in columns from the right edge
    set column 0
    set x_next [expr {$core_right - $edge}]
    set y_next [expr {$core_low + $edge}]
    foreach entry $macros {
      if {$y_next + $height > $core_top - $edge} {
        incr column
        set x_next [expr {$x_next - $width - $channel}]
        set y_next [expr {$core_low + $edge}]
      }
      set x [expr {$x_next - $width}]
      if {$x < $core_left + $channel} {
        error "macros: the core is too small for [llength $macros] macros"
      }
      set x [snap_x $x]
      set y [snap_y_up $y_next]
      place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0 -exact
      set y_next [expr {$y + $height + $gap}]
    }
    puts "macros: [expr {$column + 1}] columns"
  }
  bands {
    # Fill rows of macros from the top edge down, then from the bottom edge up, so that the
    # macros of one RAM, which sort together, share one half of the core. The macros block M1
    # to M4, and a wire that leaves a band crosses them on M5 and M7, where one that leaves a
    # column has M6 alone.
    set pitch    [expr {$width + $channel}]
    set per_band [expr {int(($core_right - $core_left - 2 * $edge) / $pitch)}]
    if {$per_band < 1} {
      error "macros: the core is too narrow for one macro"
    }
    set bands [expr {([llength $macros] + $per_band - 1) / $per_band}]
    set upper [expr {($bands + 1) / 2}]

    # Find the low edge of each band, with at least the gap between bands
    set rows {}
    set y_next [expr {$core_top - $edge}]
    for {set band 0} {$band < $upper} {incr band} {
      set y [snap_y_down [expr {$y_next - $height}]]
      lappend rows $y
      set y_next [expr {$y - $gap}]
    }
    set upper_low [expr {$y_next + $gap}]
    set y_next [expr {$core_low + $edge}]
    for {set band $upper} {$band < $bands} {incr band} {
      set y [snap_y_up $y_next]
      lappend rows $y
      set y_next [expr {$y + $height + $gap}]
    }
    set lower_top [expr {$y_next - $gap}]
    if {$lower_top + $channel > $upper_low} {
      error "macros: the bands of [llength $macros] macros leave no room for the cells"
    }

    # Place each band from the right edge
    set index 0
    foreach entry $macros {
      set y [lindex $rows [expr {$index / $per_band}]]
      set place [expr {$index % $per_band}]
      set x [snap_x [expr {$core_right - $edge - $place * $pitch - $width}]]
      if {$x < $core_left + $channel} {
        error "macros: the core is too small for [llength $macros] macros"
      }
      place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0 -exact
      incr index
    }
    puts "macros: $bands bands of up to $per_band, $upper along the top edge"

    # Keep the standard cells out of the bands where the unit asks for it.
    # Left free, the placer packed all of the far store's cells into the channels and edge strips
    # beside its macros, where a horizontal wire has M6 alone, and left the rows between the
    # bands empty. The blockage is soft, so that the repair can still put buffers in the
    # channels to reach the macro pins, and the tap cells under it stay legal.
    if {[info exists ::env(PNR_CLEAR_BANDS)] && $::env(PNR_CLEAR_BANDS)} {
      set clear_low [expr {$lower_top > $core_low + $edge ? $lower_top : $core_low}]
      create_blockage -soft -region [list $core_left $upper_low $core_right $core_top]
      if {$clear_low > $core_low} {
        create_blockage -soft -region [list $core_left $core_low $core_right $clear_low]
      }
      puts [format "macros: placement kept below %.2f um and above %.2f um for buffers" \
        $clear_low $upper_low]
    }
  }
  default {
    error "macros: unknown arrangement $arrangement"
  }
}
