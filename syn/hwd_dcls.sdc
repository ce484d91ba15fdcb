# ============================================================================
# hwd_dcls.sdc  Clocks and port delays of the subsystem
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set core_period    2353
set ref_period     20000
set core_insertion 387

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name ref_clk  -period $ref_period  [get_ports i_ref_clk]

# Port delays are given against core_io, a virtual copy of the core clock.
# The registers beyond the ports hang on the SoC's tree of that clock, which
# is taken to have the insertion delay of this block's own tree, so core_io
# carries it as source latency. Until the tree is built, core_clk carries the
# same figure as ideal latency. The value is the middle of the extracted tree
# at the slow corner of the layout of 968e49a (351 ps to 423 ps). The tree step
# partly aims at this latency, so the value must be checked after each layout.
# One figure serves both corners, so at the fast corner, where the tree is
# near 250 ps, output hold is checked against a later SoC clock than the
# block's own.
create_clock -name core_io -period $core_period
set_clock_latency -source $core_insertion [get_clocks core_io]
set_clock_latency $core_insertion [get_clocks core_clk]

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------
# The reference clock comes from an independent oscillator, and every
# crossing goes through a synchronizer wrapper or a handshake. No crossing is
# timed against a clock edge, so hold is not checked across, and each path
# gets a data-path bound instead of a clock group, which would leave the
# buses below untimed. -ignore_clock_latency is the router's form of a
# datapath-only delay.
set core_clocks [get_clocks {core_clk core_io}]
set ref_clocks  [get_clocks ref_clk]

set_false_path -hold -from $core_clocks -to $ref_clocks
set_false_path -hold -from $ref_clocks  -to $core_clocks

# Single-bit synchronizer inputs. One core period keeps every crossing
# endpoint constrained, and it is far below the synchronizer time.
set_max_delay -ignore_clock_latency $core_period -from $core_clocks -to $ref_clocks
set_max_delay -ignore_clock_latency $core_period -from $ref_clocks  -to $core_clocks

# The buses are named by their registers, which exist only in the mapped
# netlist, so synthesis leaves them to the two lines above. A pattern that
# matches no register stops the run.
proc crossing_cells {pattern} {
  set cells [get_cells $pattern]
  if {[llength $cells] == 0} {
    error "hwd_dcls.sdc: no register matches $pattern"
  }
  return $cells
}

if {![info exists ::env(SDC_PRE_PLACEMENT)] || !$::env(SDC_PRE_PLACEMENT)} {
  # Gray count of the clock monitor, core to reference. Bits that arrive
  # within one core period of each other give a sample that is one of two
  # neighbouring counts.
  set_max_delay -ignore_clock_latency $core_period \
    -from [crossing_cells u_clkmon.core_gray_r*] \
    -to   [crossing_cells u_clkmon.u_gray_sync.stage_r*]

  # Handshake data words. The word is held from the request on, and the
  # destination takes it two of its own cycles after the request reaches
  # its synchronizer, so one destination period leaves a period for the
  # request path and the sampling edge.
  set_max_delay -ignore_clock_latency $ref_period \
    -from [crossing_cells u_clkmon.u_cfg_sync.hold_r*] \
    -to   [crossing_cells u_clkmon.u_cfg_sync.data_r*]
  set_max_delay -ignore_clock_latency $ref_period \
    -from [crossing_cells u_wdt.u_cfg_sync.hold_r*] \
    -to   [crossing_cells u_wdt.u_cfg_sync.data_r*]
  set_max_delay -ignore_clock_latency $ref_period \
    -from [crossing_cells u_wdt.u_kick_sync.hold_r*] \
    -to   [crossing_cells u_wdt.u_kick_sync.event_r*]
  set_max_delay -ignore_clock_latency $core_period \
    -from [crossing_cells u_clkmon.u_count_sync.hold_r*] \
    -to   [crossing_cells u_clkmon.u_count_sync.data_r*]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Budgets are fractions of the launching clock's period.
set max_share 0.30
set min_share 0.05

set ref_inputs  [get_ports i_ref_rst_n]
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "i_ref_rst_n"} {
    lappend core_inputs $port
  }
}

set_input_delay  -clock core_io  -max [expr {$max_share * $core_period}] $core_inputs
set_input_delay  -clock core_io  -min [expr {$min_share * $core_period}] $core_inputs
set_input_delay  -clock ref_clk  -max [expr {$max_share * $ref_period}]  $ref_inputs
set_input_delay  -clock ref_clk  -min [expr {$min_share * $ref_period}]  $ref_inputs

set_output_delay -clock core_io  -max [expr {$max_share * $core_period}] [all_outputs]
set_output_delay -clock core_io  -min [expr {$min_share * $core_period}] [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Synthesis sets SDC_PRE_PLACEMENT. Until placement each reset input is one
# unbuffered net to thousands of registers, and its delay there says nothing
# about the buffered tree of the layout, so only data inputs are timed. The
# layout flow reads this file without the variable and times both resets as
# ordinary synchronous inputs.
if {[info exists ::env(SDC_PRE_PLACEMENT)] && $::env(SDC_PRE_PLACEMENT)} {
  set_false_path -from [get_ports {i_rst_n i_ref_rst_n}]
}
