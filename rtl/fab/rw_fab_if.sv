// =============================================================================
// rw_fab_if.sv
// Local fabric channels, decode and credit return
// =============================================================================

module rw_fab_if
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  rw_node_t            i_node_id,

  // ---------------------------------------------------------------------------
  // Fabric receive channels
  // ---------------------------------------------------------------------------
  input  logic                i_rx_req_vld,
  input  rw_fab_req_t         i_rx_req,
  output logic                o_rx_req_crd,
  input  logic                i_rx_snp_vld,
  input  rw_fab_snp_t         i_rx_snp,
  output logic                o_rx_snp_crd,
  input  logic                i_rx_rsp_vld,
  input  rw_fab_rsp_t         i_rx_rsp,
  output logic                o_rx_rsp_crd,
  input  logic                i_rx_dat_vld,
  input  rw_fab_dat_t         i_rx_dat,
  output logic                o_rx_dat_crd,

  // ---------------------------------------------------------------------------
  // Fabric transmit channels
  // ---------------------------------------------------------------------------
  output logic                o_tx_req_vld,
  output rw_fab_req_t         o_tx_req,
  input  logic                i_tx_req_crd,
  output logic                o_tx_snp_vld,
  output rw_fab_snp_t         o_tx_snp,
  input  logic                i_tx_snp_crd,
  output logic                o_tx_rsp_vld,
  output rw_fab_rsp_t         o_tx_rsp,
  input  logic                i_tx_rsp_crd,
  output logic                o_tx_dat_vld,
  output rw_fab_dat_t         o_tx_dat,
  input  logic                i_tx_dat_crd,

  // ---------------------------------------------------------------------------
  // Engine event sources
  // ---------------------------------------------------------------------------
  output logic                o_req_vld,
  output rw_evt_t             o_req_evt,
  input  logic                i_req_pop,
  output logic                o_snp_vld,
  output rw_evt_t             o_snp_evt,
  input  logic                i_snp_pop,
  output logic                o_rsp_vld,
  output rw_evt_t             o_rsp_evt,
  input  logic                i_rsp_pop,
  output logic                o_dat_vld,
  output rw_evt_t             o_dat_evt,
  input  logic                i_dat_pop,

  // ---------------------------------------------------------------------------
  // Engine output queues: request, snoop, response, data
  // ---------------------------------------------------------------------------
  input  logic [3:0]          i_oq_vld,
  input  rw_omsg_t [3:0]      i_oq_msg,
  output logic [3:0]          o_oq_afull,
  input  logic                i_park_vld,
  input  rw_node_t            i_park_node,
  input  rw_fid_t             i_park_id,
  output logic                o_park_rdy,

  // ---------------------------------------------------------------------------
  // Data buffer
  // ---------------------------------------------------------------------------
  output logic                o_dbw_vld,
  output rw_slot_t            o_dbw_slot,
  output logic                o_dbw_beat,
  output rw_beat_t            o_dbw_data,
  input  logic                i_dbw_rdy,
  output logic                o_dbr_vld,
  output rw_slot_t            o_dbr_slot,
  output logic                o_dbr_free,
  input  logic                i_dbr_gnt,
  input  logic                i_dbr_dvld,
  input  logic                i_dbr_beat,
  input  rw_beat_t            i_dbr_data
);

endmodule
