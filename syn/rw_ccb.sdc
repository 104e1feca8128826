# =============================================================================
# rw_ccb.sdc
# Clock and port constraints at 533 MHz
# =============================================================================

set clk_period 1876

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name core_clk -period $clk_period [get_ports i_clk]

# Jitter moves the next edge only, so hold keeps a smaller margin for the
# skew that extraction does not show
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold  20 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The link layer, the fabric and APB each take about 30 % of the cycle
# outside the block. Unit runs use the same budget on unit ports.
set in_ports [delete_from_list [all_inputs] [get_ports i_clk]]

# The flops on the far side of a port hang on the same clock tree, so port
# delays count from the clock at a flop of this block, not from the ideal
# edge at i_clk. Counted from the ideal edge, every input path gains a hold
# requirement of the whole tree's latency, and the flow pads it with
# thousands of buffers. Before clock tree synthesis both are the same.
set clk_ref [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -max 560 -clock core_clk -reference_pin $clk_ref $in_ports
set_input_delay  -min  40 -clock core_clk -reference_pin $clk_ref $in_ports
set_output_delay -max 560 -clock core_clk -reference_pin $clk_ref [all_outputs]
set_output_delay -min  40 -clock core_clk -reference_pin $clk_ref [all_outputs]

# Port paths are reported apart from register paths, because a unit run
# only guesses the budget of its ports
group_path -name ports -from $in_ports
group_path -name ports -to [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Reset reaches its flops unbuffered until placement builds its tree, so the
# netlist check of make synth (RW_UNPLACED set) leaves reset paths untimed.
# Layout times them like any other input.
if {[info exists ::env(RW_UNPLACED)]} {
  set_false_path -from [get_ports i_rst_n]
}
