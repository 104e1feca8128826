// =============================================================================
// rw_dbuf.sv
// Data buffer, line slots in banked single-port RAM
// =============================================================================

module rw_dbuf
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,

  // Slot allocation by class
  output logic [3:0]          o_avail1,
  output logic [3:0]          o_avail2,
  output rw_slot_t [1:0]      o_free_id,
  input  logic                i_alloc_vld,
  input  rw_kind_e            i_alloc_cls,
  input  logic                i_alloc_two,
  input  logic [1:0]          i_efree_vld,
  input  rw_slot_t [1:0]      i_efree_id,

  // Fabric ingress write
  input  logic                i_fw_vld,
  input  rw_slot_t            i_fw_slot,
  input  logic                i_fw_beat,
  input  rw_beat_t            i_fw_data,
  output logic                o_fw_rdy,

  // Link receive write, never refused
  input  logic                i_lw_vld,
  input  rw_slot_t            i_lw_slot,
  input  logic                i_lw_beat,
  input  rw_beat_t            i_lw_data,

  // Fabric egress line read
  input  logic                i_fr_vld,
  input  rw_slot_t            i_fr_slot,
  input  logic                i_fr_free,
  output logic                o_fr_gnt,
  output logic                o_fr_dvld,
  output logic                o_fr_beat,
  output rw_beat_t            o_fr_data,

  // Link transmit line read
  input  logic                i_lr_vld,
  input  rw_slot_t            i_lr_slot,
  input  logic                i_lr_free,
  output logic                o_lr_gnt,
  output logic                o_lr_dvld,
  output logic                o_lr_beat,
  output rw_beat_t            o_lr_data,

  // Occupancy
  output logic [SLOT_IDX_W:0] o_used
);

endmodule
