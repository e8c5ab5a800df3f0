# ============================================================================
# pnr_modes.tcl  One timing mode per corner
# ============================================================================

# The port clock stands for the neighbours' registers, whose tree is as slow
# or as fast as this block's own at each corner. Each corner is timed in a
# mode of its own, so the port clock can take the latency of the tree at that
# corner. The scenes that the flow defines are left in an empty mode, where
# nothing is timed.
if {[llength [get_modes *]] == 1} {
  set constraints [file join $::env(OBJECTS_DIR) hk_modes.sdc]
  write_sdc $constraints
  set_mode flow
  foreach corner $::env(CORNERS) {
    set mode [string tolower $corner]
    read_sdc -mode $mode $constraints
    define_scene $corner -mode $mode -liberty $::env(${corner}_LIB_FILES)
  }
  set_mode [string tolower [lindex $::env(CORNERS) 0]]
}
