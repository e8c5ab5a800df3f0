# ============================================================================
# synth.tcl  Synthesis of hk_top and its timing reports
# ============================================================================
# Arguments: output folder, then -define NAME for each variant macro, then the
# Liberty files (cells first, macros last), then the word -- and the sources.

set out [lindex $argv 0]
set libs {}
set defines {}
set sources {}
set in_sources 0
set next_define 0
foreach word [lrange $argv 1 end] {
  if {$next_define} {
    lappend defines -define $word=1
    set next_define 0
  } elseif {$in_sources} {
    lappend sources $word
  } elseif {$word eq "--"} {
    set in_sources 1
  } elseif {$word eq "-define"} {
    set next_define 1
  } else {
    lappend libs $word
  }
}

foreach lib $libs {
  read_liberty $lib
}
read_rtl -top hk_top -blackbox fakeram7_256x256 -blackbox fakeram7_64x256 {*}$defines {*}$sources
read_sdc syn/hk_top.sdc
set threads 8
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads
file mkdir $out/stages
synthesize -stages $out/stages
report_results
report_checks -path_count 10 -format end > $out/worst_endpoints.rpt
report_checks > $out/worst_path.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt

# ---- Input-to-output paths ---------------------------------------------------
# Every port is budgeted with 40 percent of the cycle outside the block on each
# side, so no timed path may run from an input port to an output port. Each
# endpoint reached is listed with its worst start. Any such endpoint, an empty
# report or a line of it that is not understood fails the run before the netlist
# is written.
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 100000 -format end \
  > $out/port_paths.rpt
set report [open $out/port_paths.rpt r]
set port_lines [split [read $report] "\n"]
close $report
set port_paths 0
set port_unread 0
set port_none 0
foreach line $port_lines {
  if {[string trim $line] eq ""} {
    continue
  }
  if {$line eq "no path is found"} {
    incr port_none
    continue
  }
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> endpoint slack start]} {
    incr port_paths
    puts "PORT_PATH $start to $endpoint, slack $slack"
  } else {
    incr port_unread
    puts "PORT_PATH_UNREAD $line"
  }
}
puts "PORT_PATHS $port_paths input-to-output endpoints, $port_unread report lines not understood"
if {$port_paths == 0 && $port_none == 0} {
  puts "ERROR: the input-to-output report in $out/port_paths.rpt is empty"
  exit 2
}
if {$port_paths > 0 || $port_unread > 0} {
  puts "ERROR: input-to-output paths remain, see $out/port_paths.rpt"
  exit 2
}

write_netlist $out/hk_top.v
