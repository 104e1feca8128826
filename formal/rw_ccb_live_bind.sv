// =============================================================================
// rw_ccb_live_bind.sv
// Tracker bounded response on the bridge trace port
// =============================================================================

`ifdef RW_TRACE
bind rw_ccb rw_ccb_live_prop u_live_prop (.*);
`endif
