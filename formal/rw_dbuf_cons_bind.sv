// =============================================================================
// rw_dbuf_cons_bind.sv
// Slot offer completeness on the data buffer allocator
// =============================================================================

bind rw_dbuf_alloc rw_dbuf_cons_prop #(.N_FREE(N_FREE)) u_alloc_cons_prop (.*);
