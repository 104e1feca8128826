// =============================================================================
// rw_otrk.sv
// Outbound tracker, local requests to peer-homed lines
// =============================================================================

module rw_otrk
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  localparam int N     = N_OTRK,
  localparam int KINDS = 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Flop state, indexed from the unit's first global ID
  output logic      [N-1:0] o_vld,
  output rw_state_t [N-1:0] o_state,
  output logic      [N-1:0] o_rsp_arr,
  output rw_frel_e  [N-1:0] o_frel,

  // Allocation at select, one port per kind
  output logic    [KINDS-1:0] o_avail,
  output rw_trk_t [KINDS-1:0] o_free_id,
  input  logic    [KINDS-1:0] i_alloc,

  // Entry read for a tracker of this unit, data in the following cycle
  input  logic        i_rd_vld,
  input  rw_trk_t     i_rd_trk,
  input  logic        i_rd_to,
  input  rw_trk_t     i_rd_to_trk,
  input  logic        i_rd_to_offer,
  output rw_trk_ent_t o_rd_ent,
  output rw_epoch_t   o_rd_epoch,

  // Commit writes
  input logic        i_wr_vld,
  input rw_trk_t     i_wr_trk,
  input rw_trk_ent_t i_wr_ent,
  input logic        i_st_vld,
  input rw_trk_t     i_st_trk,
  input rw_state_t   i_st_state,
  input rw_frel_e    i_st_frel,
  input logic        i_free_vld,
  input rw_trk_t     i_free_trk,
  input logic        i_ret_vld,
  input rw_trk_t     i_ret_trk,
  input logic        i_frel_vld,
  input rw_trk_t     i_frel_trk,

  // Response-arrived flag, set at link unpack and cleared at commit
  input logic    [1:0] i_arr_vld,
  input rw_trk_t [1:0] i_arr_trk,
  input logic          i_arr_clr_vld,
  input rw_trk_t       i_arr_clr_trk,

  // Ages, timeouts and escalation
  input  logic      [15:0] i_to_epoch,
  input  logic      [ 3:0] i_to_limit,
  input  logic      [ 3:0] i_esc_limit,
  output logic             o_to_vld,
  output rw_trk_t          o_to_trk,
  output rw_epoch_t        o_to_epoch,
  input  logic             i_to_pop,
  output logic             o_esc,

  // Peer-lost sweep
  input  logic    i_peer_lost,
  output logic    o_pl_vld,
  output rw_trk_t o_pl_trk,
  input  logic    i_pl_pop,

  // Idle status per kind
  output logic [KINDS-1:0] o_idle
);

  rw_trk_bank #(
    .BASE(OTRK_BASE),
    .CNT0(N_OTRK)
  ) u_bank (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_vld        (o_vld),
    .o_state      (o_state),
    .o_rsp_arr    (o_rsp_arr),
    .o_frel       (o_frel),
    .o_avail      (o_avail),
    .o_free_id    (o_free_id),
    .i_alloc      (i_alloc),
    .i_rd_vld     (i_rd_vld),
    .i_rd_trk     (i_rd_trk),
    .i_rd_to      (i_rd_to),
    .i_rd_to_trk  (i_rd_to_trk),
    .i_rd_to_offer(i_rd_to_offer),
    .o_rd_ent     (o_rd_ent),
    .o_rd_epoch   (o_rd_epoch),
    .i_wr_vld     (i_wr_vld),
    .i_wr_trk     (i_wr_trk),
    .i_wr_ent     (i_wr_ent),
    .i_st_vld     (i_st_vld),
    .i_st_trk     (i_st_trk),
    .i_st_state   (i_st_state),
    .i_st_frel    (i_st_frel),
    .i_free_vld   (i_free_vld),
    .i_free_trk   (i_free_trk),
    .i_ret_vld    (i_ret_vld),
    .i_ret_trk    (i_ret_trk),
    .i_frel_vld   (i_frel_vld),
    .i_frel_trk   (i_frel_trk),
    .i_arr_vld    (i_arr_vld),
    .i_arr_trk    (i_arr_trk),
    .i_arr_clr_vld(i_arr_clr_vld),
    .i_arr_clr_trk(i_arr_clr_trk),
    .i_to_epoch   (i_to_epoch),
    .i_to_limit   (i_to_limit),
    .i_esc_limit  (i_esc_limit),
    .o_to_vld     (o_to_vld),
    .o_to_trk     (o_to_trk),
    .o_to_epoch   (o_to_epoch),
    .i_to_pop     (i_to_pop),
    .o_esc        (o_esc),
    .i_peer_lost  (i_peer_lost),
    .o_pl_vld     (o_pl_vld),
    .o_pl_trk     (o_pl_trk),
    .i_pl_pop     (i_pl_pop),
    .o_idle       (o_idle)
  );

endmodule
