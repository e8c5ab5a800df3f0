# ============================================================================
# pnr_modes.tcl  One timing mode per corner
# ============================================================================

# The port clock stands for the neighbours' registers, whose tree is as slow
# or as fast as this block's own at each corner. Each corner is timed in a
# mode of its own, so the port clock can take the latency of the tree at that
# corner. The flow reads the libraries of the first corner alone (config.mk
# leaves CORNERS unset), so the libraries of the others are read here, and
# each corner's scene is defined with its own list.
if {[llength [get_scenes *]] == 1} {
  foreach corner [lrange $::env(HK_CORNERS) 1 end] {
    foreach library $::env(${corner}_LIB_FILES) {
      read_liberty $library
    }
  }

  set constraints [file join $::env(OBJECTS_DIR) hk_modes.sdc]
  write_sdc $constraints
  foreach corner $::env(HK_CORNERS) {
    set mode [string tolower $corner]
    read_sdc -mode $mode $constraints
    define_scene $corner -mode $mode -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode [string tolower [lindex $::env(HK_CORNERS) 0]]

  # The flow's reports name a scene only where CORNERS is set, and refuse
  # several scenes otherwise. Its libraries are read by now.
  set ::env(CORNERS) $::env(HK_CORNERS)
}
