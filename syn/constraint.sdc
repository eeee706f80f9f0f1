# ============================================================================
# constraint.sdc : clock and interface timing at 425 MHz
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 time unit is the picosecond. The flow hands a value set as
# clk_period to ABC as its delay target, so the name must stay.
set clk_period       2353

# A unit laid out alone takes its gated clock as a port (clk_bank_i, for
# example), which is the same clock as clk_i behind a gate.
set clock_ports      [get_ports -quiet {clk_i clk_*_i}]

create_clock -name clk_i -period $clk_period $clock_ports

# ----------------------------------------------------------------------------
# Interface budget
# ----------------------------------------------------------------------------

# The same budget holds for the top level and for a unit laid out alone, and
# for rst_ni and test_en_i of a unit, which are driven by logic of the top.
# The units listed under the next section replace it port by port.
#
#   max 60%   The far side may use up to 60% of the period, so a block gets
#             40% (941 ps) from an input to its first flop and from its last
#             flop to an output. Two blocks that meet at a port then use at
#             most 80% together, and the other 20% is kept for the wire
#             between them and for clock skew once both are placed. A path
#             from an input straight to an output has no time left (-471 ps).
#             Between two units it is judged whole, flop to flop, in the
#             full-design timing of make synth, and at a port of the top
#             level it must be broken by a flop.
#   min 20%   The far side is taken to change its output no earlier than
#             20% (471 ps) after the edge, and an output is given the same
#             minimum delay, so the hold slack of an output is its arrival
#             plus 471 ps and cannot fail. Hold between two units is timed
#             flop to flop only on ideal clocks, in the full-design timing of
#             make synth, which reports it but does not judge it, and no run
#             times it with the clock trees of the laid-out units.
set io_min_fraction  0.20
set io_max_fraction  0.60

set io_delay_min     [expr {$io_min_fraction * $clk_period}]
set io_delay_max     [expr {$io_max_fraction * $clk_period}]

# The gated clocks of lnt_pwr leave it as clocks, not as data, so a layout of
# that unit alone gives them no output delay. Every other output is data.
set data_inputs      [all_inputs -no_clocks]
set data_outputs     {}
foreach port [all_outputs] {
  if {![string match {clk_o*} [get_full_name $port]]} {
    lappend data_outputs $port
  }
}

set_input_delay  -clock clk_i -min $io_delay_min $data_inputs
set_input_delay  -clock clk_i -max $io_delay_max $data_inputs
set_output_delay -clock clk_i -min $io_delay_min $data_outputs
set_output_delay -clock clk_i -max $io_delay_max $data_outputs

# ----------------------------------------------------------------------------
# Port budgets from the full-design timing
# ----------------------------------------------------------------------------

# Some units and blocks have port paths that a flat 40% cannot hold, from an
# input to an output (lnt_seq, lnt_desc_q, lnt_ingress, lnt_rpt, the output
# block of lnt_white, and the blocks laid out for lnt_ifft and lnt_det) or
# from an input through a wide decode to the macros (lnt_occ_buf). Their ports take
# the budgets of LNT_BUDGET_SDC, which come from the full-design timing of
# make synth-small and not from a flat 40%.
# An input gets the worst arrival at its pin of the instance, and an output
# the period less the required time beyond its pin. A port without a timed
# path there keeps the flat budget above.
#
# The budgets set the maximum delays only. Their minimum delays are arrivals
# on an ideal clock before placement (39 to 130 ps), which leave out the clock
# tree in front of the launching flop. Against the clock tree of a unit laid
# out alone they gave -350 ps of hold on the macro pins of lnt_occ_buf after
# clock tree synthesis, so the flat 20% minimum is set again after them. That
# the launching clock tree covers the difference is an assumption that no run
# has checked.
if {[info exists ::env(LNT_BUDGET_SDC)] && $::env(LNT_BUDGET_SDC) ne ""} {
  source $::env(LNT_BUDGET_SDC)
  set_input_delay  -clock clk_i -min $io_delay_min $data_inputs
  set_output_delay -clock clk_i -min $io_delay_min $data_outputs
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# Both apply to the top level only. In a unit laid out alone, rst_ni and
# test_en_i are driven by logic of the top and keep the port budget.
if {[current_design] eq "lnt_prach_top"} {

  # Timed in functional mode only. test_en_i is held low in operation and
  # changes only in scan test, where it bypasses the reset synchronizer and
  # opens every clock gate.
  set_case_analysis 0 [get_ports test_en_i]

  # rst_ni is asynchronous to clk_i, and no path from the port is timed. Its
  # assertion acts without a clock. Its release reaches the unit resets only
  # through the two synchronizer flops (rst_n is their output ANDed with
  # rst_ni), and the port qualifiers of the handshake outputs and irq_o
  # follow it while the unit outputs behind them are still held low by rst_n.
  set_false_path -from [get_ports rst_ni]
}
