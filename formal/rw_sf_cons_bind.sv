// =============================================================================
// rw_sf_cons_bind.sv
// Watched-way read-back checks on the snoop filter
// =============================================================================

bind rw_sf rw_sf_cons_prop u_sf_cons_prop (.*);
