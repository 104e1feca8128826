// =============================================================================
// rw_port_credit_bind.sv
// Credit checks on every rw_port_credit
// =============================================================================

bind rw_port_credit rw_port_credit_prop #(
  .DEPTH (DEPTH),
  .FREE_W(FREE_W)
) u_credit_prop (.*);
