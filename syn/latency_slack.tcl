# ============================================================================
# latency_slack.tcl  Port slack of a layout at other core_io latencies
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# ----------------------------------------------------------------------------
# Worst port slack per latency, corner and check
# ----------------------------------------------------------------------------
# Only the source latency of the virtual clock moves. The tree of core_clk
# stays as extracted, so a latency inside that tree is read without a new
# layout.
set report [open $::env(REPORTS_DIR)/6_latency_slack.rpt w]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach latency $::env(LATENCIES) {
  set_clock_latency -source $latency [get_clocks core_io]
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      foreach {side ends} [list inputs "-from {$inputs}" outputs "-to {$outputs}"] {
        set paths [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] \
          {*}$ends -group_path_count 1]
        if {[llength $paths] == 0} {
          set slack none
        } else {
          set slack [format %.1f [get_property [lindex $paths 0] slack]]
        }
        puts $report [format "latency %6.1f  %-3s %-7s %-6s %s" $latency $corner $side $check $slack]
      }
    }
  }
}
close $report
