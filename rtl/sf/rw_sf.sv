// =============================================================================
// rw_sf.sv
// Peer snoop filter, banked ways with victim choice
// =============================================================================

module rw_sf
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input  logic       i_clk,
  input  logic       i_rst_n,

  // Lookup, result in the following cycle
  input  logic       i_rd_vld,
  input  rw_addr_t   i_rd_addr,
  output logic       o_rd_rdy,
  output logic       o_hit,
  output rw_way_t    o_hit_way,
  output rw_sfway_t  o_hit_ent,
  output logic       o_alloc_ok,
  output rw_way_t    o_alloc_way,
  output logic       o_alloc_vic,
  output rw_sfway_t  o_alloc_ent,

  // Way write
  input  logic       i_wr_vld,
  input  rw_set_t    i_wr_set,
  input  rw_way_t    i_wr_way,
  input  rw_sfway_t  i_wr_ent,

  // Reset sweep in progress
  output logic       o_init_busy
);

endmodule
