# ============================================================================
# crossing_checks.tcl  Slack of the clock-domain crossings
# ============================================================================

# Crossing buses and their registers, as named in the mapped netlist. The
# file is sourced inside a procedure of the report step, so the list is
# global by name.
set ::crossing_buses {
  gray          u_clkmon.core_gray_r*           u_clkmon.u_gray_sync.stage_r*
  clkmon_cfg    u_clkmon.u_cfg_sync.hold_r*     u_clkmon.u_cfg_sync.data_r*
  wdt_cfg       u_wdt.u_cfg_sync.hold_r*        u_wdt.u_cfg_sync.data_r*
  wdt_kick      u_wdt.u_kick_sync.hold_r*       u_wdt.u_kick_sync.event_r*
  clkmon_count  u_clkmon.u_count_sync.hold_r*   u_clkmon.u_count_sync.data_r*
}

# Worst slack, endpoints and unconstrained endpoints of the paths between two
# sets. An unconstrained path has no finite slack. With no scene given the
# tool's default one is used.
proc crossing_line {name scene from to} {
  set options [list -path_delay max -unconstrained -group_path_count 100000 -endpoint_path_count 1]
  if {$scene ne ""} {
    lappend options -scenes [get_scenes $scene]
  }
  set paths [find_timing_paths -from $from -to $to {*}$options]
  set worst none
  set endpoints 0
  set unconstrained 0
  foreach path $paths {
    incr endpoints
    set slack [get_property $path slack]
    if {![string is double -strict $slack] || abs($slack) > 1e20} {
      incr unconstrained
      continue
    }
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst ne "none"} {
    set worst [format %.1f $worst]
  }
  return [format "cross  %-4s %-14s %s %d %d" [expr {$scene eq "" ? "-" : $scene}] $name $worst \
    $endpoints $unconstrained]
}

proc crossing_lines {scene} {
  set core [get_clocks {core_clk core_io}]
  set ref  [get_clocks ref_clk]
  set lines {}
  lappend lines [crossing_line core_to_ref $scene $core $ref]
  lappend lines [crossing_line ref_to_core $scene $ref $core]
  foreach {name from to} $::crossing_buses {
    set from_cells [get_cells $from]
    set to_cells   [get_cells $to]
    if {[llength $from_cells] == 0 || [llength $to_cells] == 0} {
      lappend lines [format "cross  %-4s %-14s none 0 0" [expr {$scene eq "" ? "-" : $scene}] $name]
      continue
    }
    lappend lines [crossing_line $name $scene $from_cells $to_cells]
  }
  return $lines
}
