# Synthesis of one top module with gatesyn

# Read the words of the command line
set top      gob_top
set list     ""
set sdc      ""
set platform ""
set out      build/synth
set defines  {}
set params   {}
set threads  4
set effort   medium
set paths    10
set mem_bits 4096
set pin_trees 4
set files    {}
set stages   ""
for {set index 0} {$index < [llength $argv]} {incr index} {
  set key [lindex $argv $index]
  switch -glob -- $key {
    -D?* {
      lappend defines [string range $key 2 end]
      continue
    }
    -G?* {
      lappend params [string range $key 2 end]
      continue
    }
  }
  incr index
  set value [lindex $argv $index]
  switch -- $key {
    -top      { set top $value }
    -list     { set list $value }
    -sdc      { set sdc $value }
    -platform { set platform $value }
    -out      { set out $value }
    -define   { lappend defines $value }
    -param    { lappend params $value }
    -threads  { set threads $value }
    -effort   { set effort $value }
    -paths    { set paths $value }
    -mem_bits { set mem_bits $value }
    -pin_trees { set pin_trees $value }
    -file     { lappend files $value }
    -stages   { set stages $value }
    default   { error "synth.tcl: unknown word $key" }
  }
}
foreach needed {list sdc platform} {
  if {[set $needed] eq ""} {
    error "synth.tcl: -$needed is required; the words are -top NAME -list FILE.f -sdc FILE.sdc\
      -platform DIR -out DIR, and any of -DNAME -GNAME=VALUE -file FILE -threads N -effort N\
      -paths N -mem_bits N -pin_trees N -stages DIR"
  }
}
file mkdir $out

# Expand a file list, with -F paths taken from the folder of the list
proc expand_list {path from_list_dir sources_var includes_var defines_var} {
  upvar 1 $sources_var sources $includes_var includes $defines_var defines
  set base [file dirname $path]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line "" line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      -F {
        incr index
        expand_list [file join $base [lindex $words $index]] 1 sources includes defines
      }
      -f {
        incr index
        expand_list [lindex $words $index] 0 sources includes defines
      }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {
            lappend includes [expr {$from_list_dir ? [file join $base $dir] : $dir}]
          }
        }
      }
      -I* {
        set dir [string range $word 2 end]
        lappend includes [expr {$from_list_dir ? [file join $base $dir] : $dir}]
      }
      -D* {
        lappend defines [string range $word 2 end]
      }
      default {
        lappend sources [expr {$from_list_dir ? [file join $base $word] : $word}]
      }
    }
  }
}

set listed   {}
set includes {}
expand_list $list 1 listed includes defines

# Add the files given alone, and read each file once
set sources {}
set seen [dict create]
foreach path [concat $listed $files] {
  set key [file normalize $path]
  if {![dict exists $seen $key]} {
    dict set seen $key 1
    lappend sources $path
  }
}
puts "synth: $top from [llength $sources] files, defines: $defines"

# Read the slow-corner RVT cells, then the register-file macro
set lib_dir [file join $platform lib NLDM]
set libs [list \
  [file join $lib_dir asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz] \
  [file join $lib_dir asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz] \
  [file join $lib_dir asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz] \
  [file join $lib_dir asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz] \
  [file join $lib_dir asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
  [file join $lib_dir fakeregfile_128x64.lib]]
puts "synth: reading [llength $libs] Liberty files"
read_liberty $libs

# Read wires and sizes from the technology, cell and macro LEF
set lef_dir [file join $platform lef]
read_lef [list \
  [file join $lef_dir asap7_tech_1x_201209.lef] \
  [file join $lef_dir asap7sc7p5t_28_R_1x_220121a.lef] \
  [file join $lef_dir fakeregfile_128x64.lef]]

# Bar the cells that the layout platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Name the sources
set read_args [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach name $defines {
  lappend read_args -define $name
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args $sources

# Refuse register arrays over the macro threshold, as the layout flow does, so that every larger
# array goes through the RAM wrapper and its macros
set_memory_limit $mem_bits

# Keep every register in the polarity of the source, for the equivalence check
set_design_rules -same_polarity
set_thread_count $threads

# Buffer every net into this many register or macro data pins in the netlist, as layout will, so
# the ideal-clock paths carry the buffer trees and not one gate driving a row of tiles; 0 leaves
# them to layout
set_layout_estimate -figures [list pin_trees $pin_trees]

# Constrain and build
puts "synth: linking and reading constraints"
read_sdc $sdc
# Keep the inner stages for the equivalence check where asked
set synth_args [list -effort $effort]
if {$stages ne ""} {
  lappend synth_args -stages $stages
}
puts "synth: building at effort $effort"
synthesize {*}$synth_args

# Write the netlist and the reports
puts "synth: writing netlist and reports to $out"
write_netlist [file join $out $top.v]
report_results > [file join $out results.txt]
report_cell_usage > [file join $out cells.txt]
report_checks -path_count $paths > [file join $out timing.txt]
report_checks -path_count 200 -format end > [file join $out endpoints.txt]
report_estimate -path_count 4 > [file join $out estimate.txt]
report_memories > [file join $out memories.txt]

# Count the macros of each RAM, with its tile rows and columns and any duplicate array
set ram_names {}
foreach cell [get_cells -filter {is_macro == true} *] {
  set name [get_full_name $cell]
  set at [string first ".g_macro." $name]
  set ram [expr {$at < 0 ? $name : [string range $name 0 [expr {$at - 1}]]}]
  if {![info exists ram_count($ram)]} {
    lappend ram_names $ram
    set ram_count($ram) 0
    set ram_copies($ram) 0
    set ram_rows($ram) {}
    set ram_cols($ram) {}
  }
  incr ram_count($ram)
  if {[string match *u_tile2 $name]} {
    incr ram_copies($ram)
  }
  if {[regexp {g_row\[([0-9]+)\]} $name -> row] && $row ni $ram_rows($ram)} {
    lappend ram_rows($ram) $row
  }
  if {[regexp {g_col2?\[([0-9]+)\]} $name -> col] && $col ni $ram_cols($ram)} {
    lappend ram_cols($ram) $col
  }
}
set handle [open [file join $out rams.txt] w]
puts $handle [format "%-64s %7s %5s %5s %7s" ram macros rows cols copies]
foreach ram [lsort $ram_names] {
  puts $handle [format "%-64s %7d %5d %5d %7d" $ram $ram_count($ram) \
    [expr {max(1, [llength $ram_rows($ram)])}] [expr {max(1, [llength $ram_cols($ram)])}] \
    $ram_copies($ram)]
}
close $handle

# Report the worst path into each instance of the top and into the outputs
set all_cells [get_cells *]
set instances [dict create]
foreach cell $all_cells {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict set instances [string range $name 0 [expr {$dot - 1}]] 1
  }
}
set unit_dir [file join $out units]
file mkdir $unit_dir
set unit_lines {}
foreach instance [concat [lsort [dict keys $instances]] outputs] {
  set unit_file [file join $unit_dir $instance.txt]
  if {$instance eq "outputs"} {
    report_checks -to [all_outputs] > $unit_file
  } else {
    report_checks -to [get_cells -quiet $instance.*] > $unit_file
  }
  set unit_slack 1e30
  set handle [open $unit_file r]
  while {[gets $handle line] >= 0} {
    if {[regexp {^Endpoint .*, slack (\S+)$} $line -> unit_slack]} {
      break
    }
  }
  close $handle
  lappend unit_lines [format "  %-12s %10.1f ps" $instance $unit_slack]
}

# Total the cells, macros and area
set macros [get_cells -filter {is_macro == true} *]
set area 0.0
foreach cell $all_cells {
  set area [expr {$area + [get_property $cell area]}]
}
set macro_area 0.0
foreach cell $macros {
  set macro_area [expr {$macro_area + [get_property $cell area]}]
}

# Take the worst slack of the timed paths and of the layout estimate, which buffers wide nets
set slack [worst_slack -max]
set estimate_slack ""
set handle [open [file join $out estimate.txt] r]
while {[gets $handle line] >= 0} {
  if {[regexp {^Path from .*, slack (\S+)$} $line -> path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
    }
  }
}
close $handle
if {$estimate_slack eq ""} {
  set estimate_slack none
} else {
  set estimate_slack [format "%.1f ps" $estimate_slack]
}

# Print the summary
set summary ""
append summary "top $top\n"
append summary [format "worst slack %.1f ps (timed paths, ideal clock)\n" $slack]
append summary "worst slack $estimate_slack (layout estimate)\n"
append summary [format "cells %d\nmacros %d\n" [llength $all_cells] [llength $macros]]
append summary [format "area %.1f um2 (macros %.1f um2)\n" $area $macro_area]
append summary "worst slack into each unit (timed paths)\n" [join $unit_lines "\n"] "\n"
set handle [open [file join $out summary.txt] w]
puts -nonewline $handle $summary
close $handle
puts "synth: summary"
puts -nonewline $summary
