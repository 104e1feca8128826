// =============================================================================
// rw_fv_entry_reset.sv
// Reset harness of the gated entry proof
// =============================================================================

bind rw_trk_entry rw_fv_reset u_reset (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n)
);
