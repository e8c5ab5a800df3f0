# ============================================================================
# pnr_signoff.tcl  Routed nets, constraints, slack and clock tree
# ============================================================================

set report $::env(REPORTS_DIR)/6_signoff.rpt
set file [open $report w]

# ---- Routed nets ---------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $file "signal_nets $signal_nets"
puts $file "unrouted_nets $unrouted_nets"
close $file

# ---- Unconstrained ports and endpoints -----------------------------------------
# Counted in the mode of each corner. The ports and endpoints behind a count
# are listed in a report of that corner.
source [file join $::env(HK_SYN_DIR) constraint_check.tcl]
foreach corner $::env(HK_CORNERS) {
  if {[llength [get_modes [string tolower $corner]]] == 0} {
    error "no timing mode of corner $corner"
  }
  set_mode [string tolower $corner]
  set listing [file join $::env(REPORTS_DIR) 6_unconstrained_$corner.rpt]
  lassign [unconstrained_counts $listing] ports endpoints unread
  set file [open $report a]
  puts $file "unconstrained $corner ports $ports endpoints $endpoints unread $unread"
  close $file
}
set_mode [string tolower [lindex $::env(HK_CORNERS) 0]]

# ---- Worst path per corner -----------------------------------------------------
# The slack of each check is the one of the worst path printed below its title.
foreach corner $::env(HK_CORNERS) {
  foreach {check delay} {setup max hold min} {
    set file [open $report a]
    puts $file "path $check $corner"
    close $file
    report_checks -path_delay $delay -scenes $corner -fields {fanout} -digits 1 >> $report
  }
}

# ---- Clock tree per corner -----------------------------------------------------
# Each corner is timed in its own mode (pnr_modes.tcl), and the latency report
# sees the mode of commands alone.
foreach corner $::env(HK_CORNERS) {
  if {[llength [get_modes [string tolower $corner]]] == 0} {
    error "no timing mode of corner $corner"
  }
  set_mode [string tolower $corner]
  set file [open $report a]
  puts $file "clock $corner"
  close $file
  report_clock_latency -clock clk -scenes $corner -digits 1 >> $report
}
set_mode [string tolower [lindex $::env(HK_CORNERS) 0]]
