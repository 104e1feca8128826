// =============================================================================
// rw_tb.vlt
// Lint waivers of the top-level testbench build
// =============================================================================

`verilator_config

// The RTL is linted under its own waivers by the lint target, and its units
// are filled in separately, so this build reports testbench warnings only.
lint_off -file "*rtl/*"

// Combinational loops in the design are the elab target's finding. Here they
// only cost simulation speed, so the build goes on.
lint_off -rule UNOPTFLAT -file "*rtl/*"

// Bridge outputs are copied whole into the sampled record, and some fields
// (interrupt, unused trace fields in shipped builds) are read by no check.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/rw_tb_top.sv" -match "*irq*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/rw_tb_top.sv" -match "*trc*"

// Class members set or read only through a handle from another class are
// reported as unused or undriven, because the usage analysis does not follow
// class handles.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.svh" -match "Signal is not used*"
lint_off -rule UNDRIVEN -file "*dv/tb/*.svh" -match "Signal is not driven*"

// Socket and agent numbers index two- and four-entry arrays, and the checks
// read only the fields they need from whole messages and trace records.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*" -match "Bits of function variable are not used*"
