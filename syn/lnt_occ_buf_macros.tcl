# ============================================================================
# lnt_occ_buf_macros.tcl : macro placement of the occasion buffer
# ============================================================================

# The 16 macros stand in two rows of four columns, half 0 below and half 1
# above, and each column holds bank b of both halves. The two macros of a
# bank face each other across a channel that takes their shared write data,
# the read mux and the hold registers, and their backs face the next column
# across a gap that the row halos close. Every macro has its clock pin at the
# corner next to the gap between the rows, so the leaf buffers of the macro
# clock stay within a few microns of their sinks.

# ----------------------------------------------------------------------------
# Geometry (um)
# ----------------------------------------------------------------------------

set lnt_channel      20.0
set lnt_back_gap      3.0
set lnt_row_gap      10.0

set lnt_block  [ord::get_db_block]
set lnt_micron [[ord::get_db_tech] getDbUnitsPerMicron]
set lnt_core   [$lnt_block getCoreArea]

# ----------------------------------------------------------------------------
# Macros by half, bank and tile row
# ----------------------------------------------------------------------------

set lnt_pattern {gen_half\\?\[([0-9]+)\\?\]\.gen_bank\\?\[([0-9]+)\\?\].*gen_row\\?\[([0-9]+)\\?\]}
array set lnt_macro {}
set lnt_master ""
set lnt_banks 0

foreach inst [$lnt_block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  if {![regexp $lnt_pattern [$inst getName] -> half bank tile]} {
    utl::error FLW 801 "Macro [$inst getName] is not a bank tile of lnt_occ_buf."
  }
  set lnt_macro($half,$bank,$tile) [$inst getName]
  set lnt_master [$inst getMaster]
  set lnt_banks [expr {max($lnt_banks, $bank + 1)}]
}

if {[array size lnt_macro] != 4 * $lnt_banks} {
  utl::error FLW 802 "Expected 2 halves of $lnt_banks banks of 2 tiles, found [array size lnt_macro] macros."
}

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------

set lnt_width  [expr {double([$lnt_master getWidth]) / $lnt_micron}]
set lnt_height [expr {double([$lnt_master getHeight]) / $lnt_micron}]
set lnt_column [expr {2 * $lnt_width + $lnt_channel}]
set lnt_span_x [expr {$lnt_banks * $lnt_column + ($lnt_banks - 1) * $lnt_back_gap}]
set lnt_span_y [expr {2 * $lnt_height + $lnt_row_gap}]

set lnt_core_x0 [expr {double([$lnt_core xMin]) / $lnt_micron}]
set lnt_core_y0 [expr {double([$lnt_core yMin]) / $lnt_micron}]
set lnt_core_dx [expr {double([$lnt_core dx]) / $lnt_micron}]
set lnt_core_dy [expr {double([$lnt_core dy]) / $lnt_micron}]

if {$lnt_span_x > $lnt_core_dx || $lnt_span_y > $lnt_core_dy} {
  utl::error FLW 803 "Macro array of $lnt_span_x x $lnt_span_y um does not fit the core."
}

set lnt_x0 [expr {$lnt_core_x0 + ($lnt_core_dx - $lnt_span_x) / 2}]
set lnt_y0 [expr {$lnt_core_y0 + ($lnt_core_dy - $lnt_span_y) / 2}]
set lnt_y1 [expr {$lnt_y0 + $lnt_height + $lnt_row_gap}]

# Pins and clock sit on the left edge in R0, at its top end. Tile 1 is
# mirrored so that its pins face the channel, and half 1 is flipped so that
# its clock pins face the row gap.
set lnt_orient(0,1) MY
set lnt_orient(0,0) R0
set lnt_orient(1,1) R180
set lnt_orient(1,0) MX

for {set bank 0} {$bank < $lnt_banks} {incr bank} {
  set left [expr {$lnt_x0 + $bank * ($lnt_column + $lnt_back_gap)}]
  set right [expr {$left + $lnt_width + $lnt_channel}]
  foreach half {0 1} y [list $lnt_y0 $lnt_y1] {
    foreach tile {1 0} x [list $left $right] {
      place_macro -macro_name $lnt_macro($half,$bank,$tile) \
        -location [list [format %.3f $x] [format %.3f $y]] \
        -orientation $lnt_orient($half,$tile)
    }
  }
}
