// =============================================================================
// rw_trc_cons_bind.sv
// Consistency checks on the trace port
// =============================================================================

bind rw_trc rw_trc_cons_prop u_trc_cons_prop (.*);
