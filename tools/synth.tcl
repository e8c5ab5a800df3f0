# ============================================================================
# synth.tcl  Synthesis of hk_top and its timing reports
# ============================================================================
# Arguments: output folder, then the Liberty files (cells first, macros last),
# then the word -- and the source files.

set out [lindex $argv 0]
set libs {}
set sources {}
set in_sources 0
foreach word [lrange $argv 1 end] {
  if {$word eq "--"} {
    set in_sources 1
  } elseif {$in_sources} {
    lappend sources $word
  } else {
    lappend libs $word
  }
}

foreach lib $libs {
  read_liberty $lib
}
read_rtl -top hk_top -blackbox fakeram7_256x256 -blackbox fakeram7_64x256 {*}$sources
read_sdc syn/hk_top.sdc
set_thread_count 8
synthesize
report_results
report_checks -path_count 10 -format end > $out/worst_endpoints.rpt
report_checks > $out/worst_path.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
write_netlist $out/hk_top.v
