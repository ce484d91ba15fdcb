# ============================================================================
# final_checks.tcl  Slack per corner, clock and crossing, routed nets
# ============================================================================

set report_path $::env(REPORTS_DIR)/6_final_checks.rpt
set report [open $report_path w]

# ----------------------------------------------------------------------------
# Worst slack
# ----------------------------------------------------------------------------
# One line per corner, clock and check. A clock with no path in a corner is
# written as none, which the report reader refuses.
puts $report "section slack"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -scenes [get_scenes $corner] \
        -path_group $clock_name -group_path_count 1]
      if {[llength $paths] == 0} {
        set slack none
      } else {
        set slack [format %.1f [get_property [lindex $paths 0] slack]]
      }
      puts $report [format "slack  %-4s %-10s %-6s %s" $corner $clock_name $check $slack]
    }
  }
}

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------
# Per corner, both directions and each bus bounded by name. The reader fails
# a crossing with an unconstrained endpoint, no path or negative slack.
source [file join [file dirname [info script]] crossing_checks.tcl]

puts $report "section cross"
foreach corner $::env(CORNERS) {
  foreach line [crossing_lines $corner] {
    puts $report $line
  }
}

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# Earliest and latest arrival of each propagated clock at its register pins,
# rising edges, as extracted. The reader compares the insertion figure of the
# constraints with the tree at the slow corner.
puts $report "section tree"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    if {![get_property $clock is_propagated]} {
      continue
    }
    set clock_name [get_name $clock]
    sta::with_output_to_variable text {
      report_clock_latency -corner $corner -clock $clock_name
    }
    set found 0
    foreach line [split $text "\n"] {
      if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> early late]} {
        puts $report [format "tree   %-4s %-10s %.1f %.1f" $corner $clock_name $early $late]
        set found 1
        break
      }
    }
    if {!$found} {
      puts $report [format "tree   %-4s %-10s none" $corner $clock_name]
    }
  }
}

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set routed   0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "section nets"
puts $report [format "nets   routed   %d" $routed]
puts $report [format "nets   unrouted %d" $unrouted]

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------
set instances [[ord::get_db_block] getInsts]
set cells  0
set macros 0
foreach instance $instances {
  set master [$instance getMaster]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] eq "CORE"} {
    incr cells
  }
}
puts $report "section size"
puts $report [format "size   cells    %d" $cells]
puts $report [format "size   macros   %d" $macros]
puts $report "end"
close $report
puts "final_checks: wrote $report_path"
