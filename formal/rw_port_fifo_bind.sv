// =============================================================================
// rw_port_fifo_bind.sv
// FIFO checks on every rw_port_fifo
// =============================================================================

bind rw_port_fifo rw_fifo_prop #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_fifo_prop (.*);
