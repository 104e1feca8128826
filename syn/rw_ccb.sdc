# =============================================================================
# rw_ccb.sdc
# Clock and port constraints at 533 MHz
# =============================================================================

set clk_period 1876

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name core_clk -period $clk_period [get_ports i_clk]

# Ports are timed against a virtual clock that arrives with the insertion
# delay of a tree, because the flops beyond a port hang on the same tree.
# The virtual clock carries it as source latency, which stays when the flow
# propagates every clock. The ideal core_clk carries it as network latency,
# so nothing moves before clock-tree synthesis, and the built tree replaces
# it afterwards. 100 ps lies in the 64 to 148 ps of the rw_csr tree at WC.
set io_latency 100
create_clock -name io_clk -period $clk_period
set_clock_latency -source $io_latency [get_clocks io_clk]
set_clock_latency $io_latency [get_clocks core_clk]

# Jitter moves the next edge only, so hold keeps a smaller margin for the
# skew that extraction does not show
set_clock_uncertainty -setup 50 [get_clocks {core_clk io_clk}]
set_clock_uncertainty -hold  20 [get_clocks {core_clk io_clk}]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The link layer, the fabric and APB each take about 30 % of the cycle
# outside the block. Unit runs use the same budget on unit ports.
set in_ports [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -max 560 -clock io_clk $in_ports
set_input_delay  -min  40 -clock io_clk $in_ports
set_output_delay -max 560 -clock io_clk [all_outputs]
set_output_delay -min  40 -clock io_clk [all_outputs]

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
