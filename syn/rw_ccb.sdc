# =============================================================================
# rw_ccb.sdc
# Clock and port constraints at 533 MHz
# =============================================================================

set clk_period        1876
set setup_uncertainty   50

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name core_clk -period $clk_period [get_ports i_clk]

# Jitter moves the next edge only, so hold keeps a smaller margin for the
# skew that extraction does not show
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold  20 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set in_ports [delete_from_list [all_inputs] [get_ports i_clk]]

# The flops on the far side of a port hang on the same clock tree, so port
# delays count from the clock at a flop of this block, not from the ideal
# edge at i_clk. Counted from the ideal edge, every input path gains a hold
# requirement of the whole tree's latency, and the flow pads it with
# thousands of buffers. Before clock tree synthesis both are the same.
set clk_ref [lindex [all_registers -edge_triggered -clock_pins] 0]

# Maximum delays. The link layer, the fabric and APB each take about 30 % of
# the cycle outside the block. A unit alone leaves each port the cycle less
# its own share from the budget file, so that the unit on the far side of
# the port keeps the rest.
set external_delay 560
set cycle          [expr {$clk_period - $setup_uncertainty}]
set design         [lindex [split [current_design] "\$"] 0]

if {$design eq "rw_ccb"} {
  set_input_delay  -max $external_delay -clock core_clk -reference_pin $clk_ref $in_ports
  set_output_delay -max $external_delay -clock core_clk -reference_pin $clk_ref [all_outputs]
} else {
  source [file join $::env(PROJECT_ROOT) syn rw_budget.tcl]
  set by_delay [dict create]
  foreach port [concat $in_ports [all_outputs]] {
    set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
    set share [rw_port_share $design $name]
    if {$share eq "block"} {
      set delay $external_delay
    } elseif {[string is integer -strict $share] && $share > 0 && $share <= $cycle} {
      set delay [expr {$cycle - $share}]
    } else {
      error "rw_ccb.sdc: $design $name has no usable share ('$share')"
    }
    dict lappend by_delay [list [get_property $port direction] $delay] $port
  }
  dict for {key ports} $by_delay {
    lassign $key direction delay
    if {$direction eq "input"} {
      set_input_delay -max $delay -clock core_clk -reference_pin $clk_ref $ports
    } else {
      set_output_delay -max $delay -clock core_clk -reference_pin $clk_ref $ports
    }
  }
}

# Minimum delays hold for every port alike
set_input_delay  -min 40 -clock core_clk -reference_pin $clk_ref $in_ports
set_output_delay -min 40 -clock core_clk -reference_pin $clk_ref [all_outputs]

# Port paths are reported apart from register paths
group_path -name ports -from $in_ports
group_path -name ports -to [all_outputs]

# -----------------------------------------------------------------------------
# Port loads and driving cells
# -----------------------------------------------------------------------------

# Every output drives a flop D pin (fF) through the route to the next unit,
# taken as 50 um because the larger unit dies are 70 to 100 um on a side and
# a port lies about half a side from its partner. The wire figure (fF/um) is
# the platform's signal wire. Block ports take the same figures.
set port_pin_cap       0.53
set port_wire_length   50
set port_wire_cap      0.173
set port_driving_cell  BUFx2_ASAP7_75t_R

set_load [expr {$port_pin_cap + $port_wire_length * $port_wire_cap}] [all_outputs]

# Reset takes the same cell. Placement buffers every input port and builds
# the reset tree inside the block, so the driver outside sees one buffer.
set_driving_cell -lib_cell $port_driving_cell $in_ports

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# Reset reaches its flops unbuffered until placement builds its tree, so the
# netlist check of make synth (RW_UNPLACED set) leaves reset paths untimed.
# Layout times them like any other input.
if {[info exists ::env(RW_UNPLACED)]} {
  set_false_path -from [get_ports i_rst_n]
}
