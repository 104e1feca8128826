// =============================================================================
// rw_vca.sv
// Link VC queues, credits and arbitration
// =============================================================================

module rw_vca
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_peer_lost,

  // Engine output queues: request, snoop, response, data
  input  logic [3:0]      i_oq_vld,
  input  rw_omsg_t [3:0]  i_oq_msg,
  output logic [3:0]      o_oq_afull,

  // Credits returned by the peer
  input  logic            i_crd_vld,
  input  rw_lcrd_t        i_crd,

  // Headers for the next flit
  output logic [3:0]      o_pk_vld,
  output rw_omsg_t [3:0]  o_pk_msg,
  input  logic            i_pk_rdy
);

endmodule
