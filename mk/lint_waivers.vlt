// =============================================================================
// lint_waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// Package constants and helpers are shared by every unit and the testbench,
// so any one build leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
