// =============================================================================
// rw_trc_cons_prop.sv
// Filter read-back and tracker ownership on the trace
// =============================================================================

module rw_trc_cons_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic    i_clk,
  input logic    i_rst_n,
  input logic    o_trc_vld,
  // The checks read a few fields of the record
  /* verilator lint_off UNUSEDSIGNAL */
  input rw_trc_t o_trc
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int N_WAY_ALL = SF_SETS * SF_WAYS;
  localparam int WAY_IDX_W = SF_SET_W + SF_WAY_W;

  logic commit;

  assign commit = o_trc_vld && !o_trc.frel;

  // ---------------------------------------------------------------------------
  // Filter image
  // ---------------------------------------------------------------------------

  // Every way is zero after the reset sweep. Only the written flags are reset,
  // because the full-size image is too wide to clear in one assignment.
  rw_sfway_t                 image_r  [N_WAY_ALL];
  logic      [  SF_WAYS-1:0] written_r[  SF_SETS];
  logic      [WAY_IDX_W-1:0] way_idx;
  rw_sfway_t                 way_last;

  assign way_idx  = {o_trc.sf_set, o_trc.sf_way};
  assign way_last = written_r[o_trc.sf_set][o_trc.sf_way] ? image_r[way_idx] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SF_SETS; i++) begin
        written_r[i] <= '0;
      end
    end else if (commit && o_trc.sf_wr) begin
      written_r[o_trc.sf_set][o_trc.sf_way] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit && o_trc.sf_wr) begin
      image_r[way_idx] <= o_trc.sf_new;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker owners
  // ---------------------------------------------------------------------------

  // A release that rides with a commit is applied after it
  logic [N_TRK-1:0] held_r;
  logic [N_TRK-1:0] held_mid;
  logic [N_TRK-1:0] held_nxt;

  always_comb begin
    held_mid = held_r;
    if (commit && o_trc.trk_alloc) begin
      held_mid[o_trc.trk] = 1'b1;
    end
    if (commit && o_trc.trk_free) begin
      held_mid[o_trc.trk] = 1'b0;
    end
    held_nxt = held_mid;
    if (o_trc_vld && o_trc.rel_vld) begin
      held_nxt[o_trc.rel_trk] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Write then read
  // ---------------------------------------------------------------------------

  a_trc_sf_readback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!commit || !o_trc.sf_wr || !o_trc.sf_old_vld || (o_trc.sf_old == way_last)));

  // ---------------------------------------------------------------------------
  // Allocation and free
  // ---------------------------------------------------------------------------

  // Every ID alternates between allocation and free, so none is allocated
  // twice, freed twice or freed while free
  a_trc_trk_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!commit || !o_trc.trk_alloc || (int'(o_trc.trk) < N_TRK) && !held_r[o_trc.trk]));

  a_trc_trk_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!commit || !o_trc.trk_free || (int'(o_trc.trk) < N_TRK) && (held_r[o_trc.trk] || o_trc.trk_alloc)));

  a_trc_rel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_trc_vld || !o_trc.rel_vld || (int'(o_trc.rel_trk) < N_TRK) && held_mid[o_trc.rel_trk]));

  // A row that waits or parks leaves its tracker allocated
  a_trc_trk_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!commit || o_trc.trk_free || !(o_trc.tent.t_wait || o_trc.tent.t_park) ||
     held_mid[o_trc.trk]));

endmodule
