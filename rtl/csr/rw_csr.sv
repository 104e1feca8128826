// =============================================================================
// rw_csr.sv
// APB registers, table window, quiesce and error log
// =============================================================================

module rw_csr
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,

  // APB3 slave
  input  logic               i_psel,
  input  logic               i_penable,
  input  logic               i_pwrite,
  input  logic [11:0]        i_paddr,
  input  logic [31:0]        i_pwdata,
  output logic [31:0]        o_prdata,
  output logic               o_pready,
  output logic               o_pslverr,
  output logic               o_irq,

  // Configuration
  output rw_node_t           o_node_id,
  output logic               o_en,
  output logic [1:0]         o_qsc_step,
  output logic [15:0]        o_to_epoch,
  output logic [3:0]         o_to_limit,
  output logic [3:0]         o_esc_limit,

  // Table window
  output logic               o_tbl_we,
  output logic [TIDX_W-1:0]  o_tbl_waddr,
  output logic [TBL_W-1:0]   o_tbl_wdata,
  output logic               o_tbl_re,
  output logic [TIDX_W-1:0]  o_tbl_raddr,
  input  logic [TBL_W-1:0]   i_tbl_rdata,

  // Status
  input  logic               i_busy,
  input  logic               i_otrk_idle,
  input  logic               i_itrk_req_idle,
  input  logic               i_itrk_idle,
  input  logic               i_sf_init_busy,
  input  logic [SLOT_IDX_W:0] i_slot_used,

  // Errors and peer loss
  input  logic               i_err_vld,
  input  logic [3:0]         i_err_code,
  input  rw_tidx_t           i_err_tidx,
  input  rw_trk_t            i_err_trk,
  input  rw_addr_t           i_err_addr,
  input  logic               i_to_vld,
  input  rw_trk_t            i_to_trk,
  input  logic               i_lnk_up,
  output logic               o_peer_lost
);

endmodule
