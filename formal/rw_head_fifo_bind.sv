// =============================================================================
// rw_head_fifo_bind.sv
// FIFO checks on every rw_head_fifo
// =============================================================================

bind rw_head_fifo rw_fifo_prop #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_fifo_prop (.*);
