// =============================================================================
// rw_lnk_if.sv
// Link flit packing, unpacking and receive queues
// =============================================================================

module rw_lnk_if
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_peer_lost,

  // ---------------------------------------------------------------------------
  // Link transmit lanes
  // ---------------------------------------------------------------------------
  output logic                   o_tx_hdr_vld,
  output rw_hflit_t              o_tx_hdr,
  input  logic                   i_tx_hdr_rdy,
  output logic                   o_tx_dat_vld,
  output logic      [FLIT_W-1:0] o_tx_dat,
  output rw_dtag_t               o_tx_dtag,
  input  logic                   i_tx_dat_rdy,

  // ---------------------------------------------------------------------------
  // Link receive lanes
  // ---------------------------------------------------------------------------
  input logic                   i_rx_hdr_vld,
  input rw_hflit_t              i_rx_hdr,
  input logic                   i_rx_dat_vld,
  input logic      [FLIT_W-1:0] i_rx_dat,
  input rw_dtag_t               i_rx_dtag,

  // ---------------------------------------------------------------------------
  // Headers offered by the VC arbiter, one per VC
  // ---------------------------------------------------------------------------
  input  logic     [3:0] i_pk_vld,
  input  rw_omsg_t [3:0] i_pk_msg,
  output logic           o_pk_rdy,
  output logic           o_crd_vld,
  output rw_lcrd_t       o_crd,

  // ---------------------------------------------------------------------------
  // Engine event sources
  // ---------------------------------------------------------------------------
  output logic    o_req_vld,
  output rw_evt_t o_req_evt,
  input  logic    i_req_pop,
  output logic    o_snp_vld,
  output rw_evt_t o_snp_evt,
  input  logic    i_snp_pop,
  output logic    o_rsp_vld,
  output rw_evt_t o_rsp_evt,
  input  logic    i_rsp_pop,
  output logic    o_dat_vld,
  output rw_evt_t o_dat_evt,
  input  logic    i_dat_pop,

  // Response-arrived flag for the target tracker
  output logic    [1:0] o_arr_vld,
  output rw_trk_t [1:0] o_arr_trk,

  // Fast release after transmission
  output logic    o_rel_vld,
  output rw_rel_t o_rel,
  input  logic    i_rel_pop,

  // ---------------------------------------------------------------------------
  // Data buffer
  // ---------------------------------------------------------------------------
  output logic     o_dbw_vld,
  output rw_slot_t o_dbw_slot,
  output logic     o_dbw_beat,
  output rw_beat_t o_dbw_data,
  output logic     o_dbr_vld,
  output rw_slot_t o_dbr_slot,
  output logic     o_dbr_beat,
  input  logic     i_dbr_gnt,
  input  rw_beat_t i_dbr_data,
  output logic     o_dbr_free_vld,
  output rw_slot_t o_dbr_free_id
);

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------

  rw_lnk_rx u_rx (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_peer_lost (i_peer_lost),
    .i_rx_hdr_vld(i_rx_hdr_vld),
    .i_rx_hdr    (i_rx_hdr),
    .i_rx_dat_vld(i_rx_dat_vld),
    .i_rx_dat    (i_rx_dat),
    .i_rx_dtag   (i_rx_dtag),
    .o_crd_vld   (o_crd_vld),
    .o_crd       (o_crd),
    .o_req_vld   (o_req_vld),
    .o_req_evt   (o_req_evt),
    .i_req_pop   (i_req_pop),
    .o_snp_vld   (o_snp_vld),
    .o_snp_evt   (o_snp_evt),
    .i_snp_pop   (i_snp_pop),
    .o_rsp_vld   (o_rsp_vld),
    .o_rsp_evt   (o_rsp_evt),
    .i_rsp_pop   (i_rsp_pop),
    .o_dat_vld   (o_dat_vld),
    .o_dat_evt   (o_dat_evt),
    .i_dat_pop   (i_dat_pop),
    .o_arr_vld   (o_arr_vld),
    .o_arr_trk   (o_arr_trk),
    .o_dbw_vld   (o_dbw_vld),
    .o_dbw_slot  (o_dbw_slot),
    .o_dbw_beat  (o_dbw_beat),
    .o_dbw_data  (o_dbw_data)
  );

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  // Receive entries taken by the engine are returned in the next flit
  logic [3:0] crd_free;

  assign crd_free[VC_REQ] = i_req_pop;
  assign crd_free[VC_SNP] = i_snp_pop;
  assign crd_free[VC_RSP] = i_rsp_pop;
  assign crd_free[VC_DAT] = i_dat_pop;

  rw_lnk_tx u_tx (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_peer_lost   (i_peer_lost),
    .o_tx_hdr_vld  (o_tx_hdr_vld),
    .o_tx_hdr      (o_tx_hdr),
    .i_tx_hdr_rdy  (i_tx_hdr_rdy),
    .o_tx_dat_vld  (o_tx_dat_vld),
    .o_tx_dat      (o_tx_dat),
    .o_tx_dtag     (o_tx_dtag),
    .i_tx_dat_rdy  (i_tx_dat_rdy),
    .i_pk_vld      (i_pk_vld),
    .i_pk_msg      (i_pk_msg),
    .o_pk_rdy      (o_pk_rdy),
    .i_crd_free    (crd_free),
    .o_rel_vld     (o_rel_vld),
    .o_rel         (o_rel),
    .i_rel_pop     (i_rel_pop),
    .o_dbr_vld     (o_dbr_vld),
    .o_dbr_slot    (o_dbr_slot),
    .o_dbr_beat    (o_dbr_beat),
    .i_dbr_gnt     (i_dbr_gnt),
    .i_dbr_data    (i_dbr_data),
    .o_dbr_free_vld(o_dbr_free_vld),
    .o_dbr_free_id (o_dbr_free_id)
  );

endmodule
