# ============================================================================
# hwd_dcls.sdc  Clocks and port delays of the subsystem
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set core_period 2353
set ref_period  20000

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name ref_clk  -period $ref_period  [get_ports i_ref_clk]

# The reference clock comes from an independent oscillator, and every
# crossing goes through a synchronizer wrapper.
set_clock_groups -asynchronous -group [get_clocks core_clk] -group [get_clocks ref_clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set input_max  [expr {0.30 * $core_period}]
set input_min  [expr {0.05 * $core_period}]
set output_max [expr {0.30 * $core_period}]
set output_min [expr {0.05 * $core_period}]

set_input_delay  -clock core_clk -max $input_max  $data_inputs
set_input_delay  -clock core_clk -min $input_min  $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# The synchronous resets are held for many cycles and their fan-out is only
# buffered in layout, so they are not timed as single-cycle paths.
set_false_path -from [get_ports {i_rst_n i_ref_rst_n}]
