# Sign-off figures of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl

# Take the last layout that the flow wrote
set stage ""
foreach {odb sdc} {6_final.odb 6_final.sdc 6_1_fill.odb 6_1_fill.sdc 5_route.odb 5_route.sdc} {
  if {[file exists [file join $::env(RESULTS_DIR) $odb]]
      && [file exists [file join $::env(RESULTS_DIR) $sdc]]} {
    set stage $odb
    break
  }
}
if {$stage eq ""} {
  error "signoff: no routed layout"
}
puts "signoff: reading $stage"
load_design $odb $sdc
set_propagated_clock [all_clocks]

# Run the port clock hook of the layout steps, which is not kept in the layout
source_step_tcl PRE SIGNOFF

# Time with the extracted wires where the flow wrote them
set spef [file join $::env(RESULTS_DIR) 6_final.spef]
if {$stage eq "6_final.odb" && [file exists $spef]} {
  read_spef $spef
} else {
  puts "signoff: no extracted parasitics, estimating from the placement"
  estimate_parasitics -placement
}

# Count signal nets with two or more pins and those without a wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    if {[llength $unrouted_names] < 20} {
      lappend unrouted_names [$net getName]
    }
  }
}

# Count the violations that the detailed router left
set drc_violations -1
set drc_report [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
set route_log [file join $::env(LOG_DIR) 5_2_route.json]
if {[file exists $route_log]} {
  set handle [open $route_log r]
  set text [read $handle]
  close $handle
  if {[regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} $text -> count]} {
    set drc_violations $count
  }
}
if {$drc_violations < 0 && [file exists $drc_report]} {
  set handle [open $drc_report r]
  set drc_violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
}

# Take the worst setup and hold slack at each corner
set lines {}
lappend lines "layout $stage"
lappend lines "signal_nets $signal_nets"
lappend lines "unrouted_nets $unrouted_nets"
lappend lines "drc_violations $drc_violations"
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -corner $corner -$min_max]
    lappend lines [format "%s_%s %.1f" $check $corner $slack]
  }
}
foreach name $unrouted_names {
  lappend lines "unrouted $name"
}

# Take the worst setup path of each kind at each corner, with the count of failing endpoints.
# A unit whose RTL misses the clock fails mostly in one kind, and the count shows how far the
# layout spreads it.
set registers [all_registers]
set register_inputs [all_registers -data_pins]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set group_lines {}
lappend group_lines [format "%-10s %-6s %10s %8s  %s" group corner worst failing path]
foreach {group from to} [list in_to_reg $inputs $register_inputs reg_to_reg $registers \
    $register_inputs reg_to_out $registers $outputs in_to_out $inputs $outputs] {
  foreach corner $::env(CORNERS) {
    set worst [find_timing_paths -from $from -to $to -path_delay max -corner $corner \
      -group_path_count 1]
    if {[llength $worst] == 0} {
      lappend group_lines [format "%-10s %-6s %10s %8s  %s" $group $corner none 0 -]
      continue
    }
    set path [lindex $worst 0]
    set slack [get_property $path slack]
    set failing [llength [find_timing_paths -from $from -to $to -path_delay max \
      -corner $corner -group_path_count 50000 -endpoint_path_count 1 -slack_max -0.01]]
    set ends "[get_full_name [get_property $path startpoint]] to\
      [get_full_name [get_property $path endpoint]]"
    lappend group_lines [format "%-10s %-6s %10.1f %8d  %s" $group $corner $slack $failing $ends]
  }
}

# Write the figures and the worst paths
set handle [open $::env(PNR_SIGNOFF) w]
puts $handle [join $lines "\n"]
close $handle
puts [join $lines "\n"]

set handle [open $::env(PNR_GROUPS) w]
puts $handle [join $group_lines "\n"]
close $handle
puts [join $group_lines "\n"]

set handle [open $::env(PNR_PATHS) w]
close $handle
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -corner $corner -path_delay $min_max -group_path_count 5 \
      -fields {slew capacitance fanout} -format full_clock_expanded >> $::env(PNR_PATHS)
  }
}
