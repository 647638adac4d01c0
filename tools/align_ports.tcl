# Port clock alignment

# Give each corner a timing mode of its own, once per step
# laypnr aligns a virtual clock once per mode, so with both corners in one mode the port clock
# takes the earliest arrival of either corner and the latest of either. The flow's own scenes
# stay behind in a mode without constraints, where nothing is timed, and the new scenes take
# their names.
if {[llength [get_modes]] == 1 && [info exists ::env(CORNERS)] && [llength $::env(CORNERS)] > 1} {
  set port_modes_sdc [file join $::env(RESULTS_DIR) port_modes.sdc]
  align_virtual_clocks -stop
  write_sdc -no_timestamp $port_modes_sdc
  set_mode flow_corners
  foreach port_mode $::env(CORNERS) {
    read_sdc -mode $port_mode $port_modes_sdc
    define_scene $port_mode -mode $port_mode -liberty $::env([string toupper $port_mode]_LIB_FILES)
  }
  set_mode [lindex $::env(CORNERS) 0]

  # Give the new scenes the platform's wire values
  if {[info exists ::env(LAYER_PARASITICS_FILE)] && $::env(LAYER_PARASITICS_FILE) ne ""} {
    source $::env(LAYER_PARASITICS_FILE)
  } else {
    source [file join $::env(PLATFORM_DIR) setRC.tcl]
  }
  puts "ports: modes [join $::env(CORNERS) {, }], each with its own port clock"
}

# Let the virtual clock of each mode follow the tree at the registers from here on
align_virtual_clocks -follow
