// =============================================================================
// rw_dbuf_alloc_bind.sv
// Slot checks on the data buffer allocator
// =============================================================================

bind rw_dbuf_alloc rw_dbuf_alloc_prop #(.N_FREE(N_FREE)) u_alloc_prop (.*);
