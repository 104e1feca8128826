// =============================================================================
// rw_vca_live_bind.sv
// Bounded response checks on the VC arbiter
// =============================================================================

bind rw_vca rw_vca_live_prop u_vca_live_prop (.*);
