# ============================================================================
# constraint_check.tcl  Ports and endpoints left without constraints
# ============================================================================

# ---- Count ---------------------------------------------------------------------
# check_setup lists the inputs without an input delay, the outputs without an
# output delay and the endpoints that no check times, each list under a
# warning that gives its length. A line that is not understood, a warning of
# another kind or a list that disagrees with its length counts as unread, and
# fails the check as an unconstrained port would. Timing is brought up to
# date first, so that the warnings of the update go to the log and not into
# the listing.
proc unconstrained_counts {listing} {
  report_worst_slack -max
  check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $listing
  set file [open $listing r]
  set lines [split [read $file] "\n"]
  close $file

  set groups {}
  set unread 0
  foreach line $lines {
    if {[string trim $line] eq ""} {
      continue
    }
    if {[regexp {^Warning: There (?:is|are) (\d+) (.+)\.$} $line -> stated what]} {
      lappend groups [list $what $stated 0]
    } elseif {[llength $groups] > 0 && [regexp {^\s+\S} $line]} {
      lset groups end 2 [expr {[lindex $groups end 2] + 1}]
    } else {
      incr unread
    }
  }

  set ports 0
  set endpoints 0
  foreach group $groups {
    lassign $group what stated listed
    if {$listed != $stated} {
      incr unread
    }
    if {[regexp {^(input|output) ports? missing set_(input|output)_delay$} $what]} {
      incr ports $stated
    } elseif {[regexp {^unconstrained endpoints?$} $what]} {
      incr endpoints $stated
    } else {
      incr unread
    }
  }
  return [list $ports $endpoints $unread]
}

# ---- Synthesized netlist -------------------------------------------------------
# Run alone, the script links the netlist with the Liberty files given (cells
# first, since the first sets the time unit), reads the constraints and fails
# unless every count is zero.
if {[info exists ::env(HK_CHECK_NETLIST)]} {
  foreach library $::env(HK_CHECK_LIBS) {
    read_liberty $library
  }
  read_verilog $::env(HK_CHECK_NETLIST)
  link_design hk_top
  read_sdc $::env(HK_CHECK_SDC)

  lassign [unconstrained_counts $::env(HK_CHECK_LISTING)] ports endpoints unread
  puts "UNCONSTRAINED ports $ports endpoints $endpoints unread $unread"
  if {$ports != 0 || $endpoints != 0 || $unread != 0} {
    puts "ERROR: ports or endpoints without constraints, see $::env(HK_CHECK_LISTING)"
    exit 1
  }
}
