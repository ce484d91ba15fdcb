# ============================================================================
# synth.tcl  gatesyn script for the full-size design
# ============================================================================

proc require_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

# Sources named by a file list, one path or +incdir+ a line
proc read_file_list {path} {
  set sources {}
  set includes {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> folder]} {
      lappend includes [string trimright $folder +]
    } else {
      lappend sources $line
    }
  }
  close $channel
  return [list $sources $includes]
}

set top       [require_env SYNTH_TOP]
set file_list [require_env SYNTH_FILE_LIST]
set libraries [require_env SYNTH_LIBS]
set sdc       [require_env SYNTH_SDC]
set out_dir   [require_env SYNTH_OUT]
set threads   [require_env SYNTH_THREADS]

# Top-level parameters as NAME=VALUE words, none by default
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  set parameters $::env(SYNTH_PARAMETERS)
}

file mkdir $out_dir
set_thread_count $threads

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libraries

lassign [read_file_list $file_list] sources includes
set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity

# Duplicated and complemented registers are the redundancy of the design, so
# none is merged into another or dropped as constant. Only unread ones go.
set_keep_registers
link_design $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
synthesize -effort medium -stages $out_dir/stages
write_netlist $out_dir/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results
report_cell_usage
report_design_area
report_checks -group_path_count 40 -format end
report_checks -path_count 1

# Worst setup slack at the endpoints that each clock captures
proc worst_slack_of {pins} {
  set worst 1e30
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  if {$worst >= 1e29} {
    return untimed
  }
  return [format %.1f $worst]
}

set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-28s %s" top $top]
foreach parameter $parameters {
  lassign [split $parameter =] name value
  puts $summary [format "%-28s %s" "parameter.$name" $value]
}
# A virtual clock clocks no register, and the outputs are given together.
foreach clock [all_clocks] {
  set pins [all_registers -clock $clock -data_pins]
  if {[llength $pins] == 0} {
    continue
  }
  set name [get_full_name $clock]
  puts $summary [format "%-28s %s" "setup_slack_ps.$name" [worst_slack_of $pins]]
}
puts $summary [format "%-28s %s" setup_slack_ps.outputs [worst_slack_of [all_outputs]]]
puts $summary [format "%-28s %s" setup_slack_ps.design [format %.1f [worst_slack -max]]]
puts $summary [format "%-28s %d" cells [llength $cells]]
puts $summary [format "%-28s %.2f" area_um2 $area]
close $summary
