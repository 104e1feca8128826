// =============================================================================
// rw_trc.sv
// Transition trace port, verification build only
// =============================================================================

module rw_trc
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic     i_clk,
  input  logic     i_rst_n,
  input  logic     i_trc_vld,
  input  rw_trc_t  i_trc,
  output logic     o_trc_vld,
  output rw_trc_t  o_trc
);

endmodule
