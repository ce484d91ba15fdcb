# ============================================================================
# macro_place.tcl  Fixed macro columns of the subsystem
# ============================================================================

# Every macro of the kit has all signal pins on its left M4 edge. Macros are
# set in back-to-back pairs of columns (spines), the left column as R0 with
# its pins to the west and the right column as MY with its pins to the east,
# so that every pin edge faces a channel of standard cells and no pin edge
# faces the back or the pins of another macro at close range. The TCM banks
# fill the lower band and the smaller macros the upper band. Positions are
# taken from the core outline, so a change of area moves the columns along.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set core_left   [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right  [expr {[$core xMax] / double($dbu)}]
set core_top    [expr {[$core yMax] / double($dbu)}]

# ----------------------------------------------------------------------------
# Spacing
# ----------------------------------------------------------------------------
set edge_margin 10.0
set stack_gap    2.0
set band_gap    12.0

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
# Patterns hold literal brackets, and names in the database may hold them
# escaped.
proc find_macro {pattern} {
  set glob [string map {[ \\[ ] \\]} $pattern]
  set found {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] getType] eq "BLOCK" &&
        [string match $glob [string map {\\ {}} [$inst getName]]]} {
      lappend found $inst
    }
  }
  if {[llength $found] != 1} {
    error "macro_place: [llength $found] macros match $pattern"
  }
  return [lindex $found 0]
}

proc macro_width {inst} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [expr {[[$inst getMaster] getWidth] / double($dbu)}]
}

proc macro_height {inst} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [expr {[[$inst getMaster] getHeight] / double($dbu)}]
}

proc stack_height {patterns} {
  set height 0.0
  foreach pattern $patterns {
    set height [expr {$height + [macro_height [find_macro $pattern]] + $::stack_gap}]
  }
  return [expr {$height - $::stack_gap}]
}

# One column, stacked upwards from bottom, with its back at spine. A west
# column has its pins on its left edge (R0) and lies left of the spine, an
# east column is mirrored (MY) and lies right of it.
proc place_column {patterns spine bottom side} {
  set y $bottom
  foreach pattern $patterns {
    set inst  [find_macro $pattern]
    set width [macro_width $inst]
    if {$side eq "west"} {
      set x [expr {$spine - $width}]
      set orientation R0
    } else {
      set x $spine
      set orientation MY
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    $inst setPlacementStatus FIRM
    set y [expr {$y + [macro_height $inst] + $::stack_gap}]
  }
  return [expr {$y - $::stack_gap}]
}

# Spines spread over the core width with equal channels between them and at
# both ends. Returns the left edge of each spine.
proc spread_spines {widths left right} {
  set total 0.0
  foreach width $widths {
    set total [expr {$total + $width}]
  }
  set channel [expr {($right - $left - $total) / ([llength $widths] + 1)}]
  if {$channel < 30.0} {
    error "macro_place: channels of [format %.1f $channel] um are too narrow"
  }
  set spines {}
  set x $left
  foreach width $widths {
    set x [expr {$x + $channel}]
    lappend spines $x
    set x [expr {$x + $width}]
  }
  return $spines
}

# ----------------------------------------------------------------------------
# TCM banks, lower band
# ----------------------------------------------------------------------------
# Each bank is one column of its two tiles, even banks on the west side of a
# spine and odd banks on the east side.
proc bank_tiles {bank} {
  set tiles {}
  foreach col {0 1} {
    lappend tiles "u_tcm.g_bank\[$bank\].u_bank.u_ram.g_row\[0\].g_col\[$col\]*"
  }
  return $tiles
}

set bank_width [macro_width [find_macro [lindex [bank_tiles 0] 0]]]
set tcm_spines [spread_spines [lrepeat 4 [expr {2.0 * $bank_width}]] $core_left $core_right]
set tcm_bottom [expr {$core_bottom + $edge_margin}]
set tcm_top    $tcm_bottom

foreach left $tcm_spines bank {0 2 4 6} {
  set spine [expr {$left + $bank_width}]
  set top [place_column [bank_tiles $bank] $spine $tcm_bottom west]
  place_column [bank_tiles [expr {$bank + 1}]] $spine $tcm_bottom east
  set tcm_top [expr {max($tcm_top, $top)}]
}

# ----------------------------------------------------------------------------
# Smaller macros, upper band
# ----------------------------------------------------------------------------
# Each spine names its west and east column, listed bottom to top.
proc tiles {prefix rows cols suffix} {
  set names {}
  foreach row $rows {
    foreach col $cols {
      lappend names "${prefix}.g_row\[$row\].g_col\[$col\].${suffix}"
    }
  }
  return $names
}

set ckpt0  "u_ckpt.g_buffer\[0\].u_ram"
set ckpt1  "u_ckpt.g_buffer\[1\].u_ram"
set log    "u_tcm.u_undo.u_log"
set ring   "u_cbuf.u_ring.g_macros"
set data   "u_cbuf.u_read.u_data_ram.g_macros"
set held   "u_cbuf.u_read.u_merge.u_held_ram.g_macros"
set filter "u_tcm.u_undo.g_filter"

set small_spines [list \
  [list [tiles $ckpt0 0 {0 1 2} *]  [tiles $ckpt1 0 {0 1 2} *]] \
  [list [tiles $log 0 {0 1 2} *]    [tiles $log 1 {0 1 2} *]] \
  [list [tiles "$filter\[0\].u_ram.g_macros" {0 1} 0 *] \
        [tiles "$filter\[1\].u_ram.g_macros" {0 1} 0 *]] \
  [list [tiles $ring {0 1 2 3} 0 *] [tiles $ring {0 1 2 3} 1 *]] \
  [list [tiles $data {0 1 2 3} 0 *] [tiles $data {0 1 2 3} 1 *]] \
  [list [tiles $held {0 1 2 3} 0 *] [tiles $held {0 1 2 3} 1 *]] \
]

set small_widths {}
foreach spine $small_spines {
  set width 0.0
  foreach column $spine {
    set width [expr {$width + [macro_width [find_macro [lindex $column 0]]]}]
  }
  lappend small_widths $width
}

set small_bottom [expr {$tcm_top + $band_gap}]
set small_limit  [expr {$core_top - $edge_margin}]
foreach spine $small_spines {
  foreach column $spine {
    if {$small_bottom + [stack_height $column] > $small_limit} {
      error "macro_place: upper band is too low for [lindex $column 0]"
    }
  }
}

foreach left [spread_spines $small_widths $core_left $core_right] spine $small_spines {
  lassign $spine west east
  set back [expr {$left + [macro_width [find_macro [lindex $west 0]]]}]
  place_column $west $back $small_bottom west
  place_column $east $back $small_bottom east
}
