# ============================================================================
# io_paths.tcl  gatesyn report of input-to-output paths
# ============================================================================

proc require_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "io_paths.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set top       [require_env SYNTH_TOP]
set libraries [require_env SYNTH_LIBS]
set sdc       [require_env SYNTH_SDC]
set netlist   [require_env IO_NETLIST]
set out_dir   [require_env IO_OUT]

# The resets are timed here, so the pre-placement exception must be off.
if {[info exists ::env(SDC_PRE_PLACEMENT)] && $::env(SDC_PRE_PLACEMENT)} {
  puts stderr "io_paths.tcl: SDC_PRE_PLACEMENT is set, the resets would stay untimed"
  exit 2
}

file mkdir $out_dir

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
read_liberty $libraries
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

report_checks -from $inputs -to $outputs -group_path_count 3000 -format end
report_checks -from $inputs -to $outputs -path_count 1
report_checks -from [get_ports i_rst_n] -to $outputs -path_count 1

# Input and output buses joined by at least one path without a register
proc bus_of {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  return $name
}

set pairs [dict create]
foreach port $inputs {
  foreach pin [get_fanout -from $port -endpoints_only] {
    if {[get_property $pin is_port]} {
      dict set pairs "[bus_of $port] [bus_of $pin]" 1
    }
  }
}

set summary [open $out_dir/io_paths.txt w]
foreach pair [lsort [dict keys $pairs]] {
  puts $summary [format "%-24s %s" {*}$pair]
}
close $summary
puts "io_paths: [dict size $pairs] input-output bus pairs in $out_dir/io_paths.txt"
