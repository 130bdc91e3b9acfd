# ============================================================================
# spk.sdc : clock and port timing of Spica-EP
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# The controller's user clock, 480 MHz. Times are in picoseconds.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Synthesis raises the setup uncertainty by syn_margin (ps), so that its
# netlist keeps that much slack for placement. Layout reads constraints of
# its own and is timed at the plain uncertainty.
if {![info exists syn_margin]} {
    set syn_margin 0
}
set_clock_uncertainty -setup [expr {50 + $syn_margin}] [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Every port is registered on both sides of the boundary, so a fifth of the
# period is left to the logic outside. Units synthesized alone get the same
# budget at their ports, which is optimistic where a neighbour drives or
# reads a port through logic.
set reset_inputs [get_ports -quiet {rst link_reset}]
set data_inputs  [delete_from_list [all_inputs] [concat [get_ports clk] $reset_inputs]]
set data_outputs [all_outputs]

set_input_delay  -max [expr {0.2 * $clk_period}] -clock clk $data_inputs
set_input_delay  -min 20 -clock clk $data_inputs
set_output_delay -max [expr {0.2 * $clk_period}] -clock clk $data_outputs
set_output_delay -min 20 -clock clk $data_outputs

# The resets are not buffered before placement, so only their delays are
# given here and their paths are timed after the reset tree is built.
set_input_delay  -max [expr {0.2 * $clk_period}] -clock clk $reset_inputs
set_input_delay  -min 20 -clock clk $reset_inputs
set_false_path   -from $reset_inputs

set_load 2 $data_outputs
