# Macro columns at the right edge of the core

# Stack the register-file macros in columns from the right edge of the core, all in R0.
# Their pins lie on the left edge only, each 48 nm from an M4 power stripe of the macro. A macro
# turned or mirrored by the macro placer faced its pins into a neighbour or took hundreds of
# router violations at them, so every macro faces open core here, with a channel on its left.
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
set gap        2.16
set edge       2.0

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
puts "macros: placing [llength $macros] macros in columns"

set column 0
set x_next [expr {$core_right - $edge}]
set y_next [expr {$core_low + $edge}]
foreach entry $macros {
  set inst   [lindex $entry 1]
  set master [$inst getMaster]
  set width  [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]

  # Start a new column where this one is full
  if {$y_next + $height > $core_top - $edge} {
    incr column
    set x_next [expr {$x_next - $width - $channel}]
    set y_next [expr {$core_low + $edge}]
  }
  set x [expr {$x_next - $width}]
  if {$x < $core_left + $channel} {
    error "macros: the core is too small for [llength $macros] macros"
  }

  # Snap y to 2.16 um, where both the rows (0.27 um) and the M4 tracks (48 nm) repeat,
  # because a macro between M4 tracks left every pin off the grid. Snap x to 0.27 um plus a
  # multiple of 0.432 um, a site edge 18 nm right of an M5 track, because the columns that
  # the router left clean in a first layout of the far store were the ones at that offset.
  set x [expr {floor(($x - 0.27) / 0.432) * 0.432 + 0.27}]
  set y [expr {ceil($y_next / 2.16 - 1e-6) * 2.16}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation R0 -exact
  set y_next [expr {$y + $height + $gap}]
}
puts "macros: [expr {$column + 1}] columns"
