// =============================================================================
// rw_cfl.sv
// Address CAM, line lock, retry queue and parking
// =============================================================================

module rw_cfl
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,

  // Compare in select, result in lookup
  input  logic      i_cmp_vld,
  input  rw_addr_t  i_cmp_addr,
  output logic      o_cmp_hit,
  output rw_trk_t   o_cmp_holder,

  // Commit operation on one subject tracker
  input  logic      i_op_vld,
  input  rw_trk_t   i_op_trk,
  input  rw_addr_t  i_op_addr,
  input  logic      i_op_ins,
  input  logic      i_op_ins_holder,
  input  logic      i_op_wait,
  input  logic      i_op_park,
  input  rw_trk_t   i_op_on_trk,
  input  logic      i_op_rel,
  input  logic      i_op_wkp,
  input  logic      i_op_resend,

  // Fast release
  input  logic      i_frel_vld,
  input  rw_trk_t   i_frel_trk,

  // Wake events
  output logic      o_wake_snp_vld,
  output rw_trk_t   o_wake_snp_trk,
  input  logic      i_wake_snp_pop,
  output logic      o_wake_req_vld,
  output rw_trk_t   o_wake_req_trk,
  output logic      o_wake_req_resend,
  input  logic      i_wake_req_pop
);

endmodule
