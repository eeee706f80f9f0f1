# ============================================================================
# lnt_occ_buf_pins.tcl : clock pin of the occasion buffer macros
# ============================================================================

# The macro clock enters on the left edge in line with the gap between the
# macro rows, where lnt_occ_buf_macros.tcl puts every macro clock pin. The
# pin placer would otherwise put it beside its register sinks. Every other
# pin is left to the pin placer.

set lnt_micron [[ord::get_db_tech] getDbUnitsPerMicron]
set lnt_die    [[ord::get_db_block] getDieArea]
set lnt_middle [expr {double([$lnt_die yMin] + [$lnt_die yMax]) / 2 / $lnt_micron}]

# M4 is the horizontal pin layer of the platform (IO_PLACER_H), which the
# floorplan stage does not export
place_pin -pin_name clk_mem_i -layer M4 \
  -location [list 0 [format %.3f $lnt_middle]] -force_to_die_boundary
