# ============================================================================
# constraint.sdc : clock and interface timing at 425 MHz
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 time unit is the picosecond
set clock_period     2353

# A unit laid out alone takes its gated clock as a port (clk_bank_i, for
# example), which is the same clock as clk_i behind a gate.
set clock_ports      [get_ports -quiet {clk_i clk_*_i}]

create_clock -name clk_i -period $clock_period $clock_ports

# ----------------------------------------------------------------------------
# Interface budget
# ----------------------------------------------------------------------------

# Logic outside the block is given at least 20% and at most 60% of the period
# on both sides, so every port must be close to a flop inside.
set io_min_fraction  0.20
set io_max_fraction  0.60

set io_delay_min     [expr {$io_min_fraction * $clock_period}]
set io_delay_max     [expr {$io_max_fraction * $clock_period}]

# rst_ni and test_en_i carry the same budget as the data inputs
set data_inputs      [all_inputs -no_clocks]
set data_outputs     [all_outputs]

set_input_delay  -clock clk_i -min $io_delay_min $data_inputs
set_input_delay  -clock clk_i -max $io_delay_max $data_inputs
set_output_delay -clock clk_i -min $io_delay_min $data_outputs
set_output_delay -clock clk_i -max $io_delay_max $data_outputs
