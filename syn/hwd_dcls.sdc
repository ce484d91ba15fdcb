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
# at the slow corner of the last layout (351 ps to 423 ps). The tree step
# partly aims at this latency, so the value must be checked after each layout.
# One figure serves both corners, so at the fast corner, where the tree is
# near 250 ps, output hold is checked against a later SoC clock than the
# block's own.
create_clock -name core_io -period $core_period
set_clock_latency -source $core_insertion [get_clocks core_io]
set_clock_latency $core_insertion [get_clocks core_clk]

# The reference clock comes from an independent oscillator, and every
# crossing goes through a synchronizer wrapper.
set_clock_groups -asynchronous \
  -group [get_clocks {core_clk core_io}] \
  -group [get_clocks ref_clk]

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
