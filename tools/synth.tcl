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
write_netlist $out/hk_top.v
