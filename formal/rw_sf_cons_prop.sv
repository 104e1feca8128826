// =============================================================================
// rw_sf_cons_prop.sv
// Filter read-back of one watched way
// =============================================================================

module rw_sf_cons_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic      i_clk,
  input logic      i_rst_n,
  input logic      i_rd_vld,
  input rw_addr_t  i_rd_addr,
  input logic      o_rd_rdy,
  input logic      o_hit,
  input rw_way_t   o_hit_way,
  input rw_sfway_t o_hit_ent,
  input rw_way_t   o_alloc_way,
  input rw_sfway_t o_alloc_ent,
  input logic      i_wr_vld,
  input rw_set_t   i_wr_set,
  input rw_way_t   i_wr_way,
  input rw_sfway_t i_wr_ent,
  input logic      o_init_busy
);

  // ---------------------------------------------------------------------------
  // Watched way
  // ---------------------------------------------------------------------------

  // The proof watches a free constant set and way, so it covers every way at
  // once. Simulation watches the way of the first write after reset.
  logic    watch_vld;
  rw_set_t watch_set;
  rw_way_t watch_way;

`ifdef FORMAL
  // Undriven, so the proof flow makes it a free input. It is sampled during
  // reset and held, which makes a symbolic constant.
  rw_set_t any_set;
  rw_way_t any_way;
  rw_set_t watch_set_r;
  rw_way_t watch_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_set_r <= any_set;
      watch_way_r <= any_way;
    end
  end

  assign watch_vld = 1'b1;
  assign watch_set = watch_set_r;
  assign watch_way = watch_way_r;
`else
  logic    watch_vld_r;
  rw_set_t watch_set_r;
  rw_way_t watch_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_vld_r <= 1'b0;
      watch_set_r <= '0;
      watch_way_r <= '0;
    end else if (i_wr_vld && !watch_vld_r) begin
      watch_vld_r <= 1'b1;
      watch_set_r <= i_wr_set;
      watch_way_r <= i_wr_way;
    end
  end

  assign watch_vld = watch_vld_r || i_wr_vld;
  assign watch_set = watch_vld_r ? watch_set_r : i_wr_set;
  assign watch_way = watch_vld_r ? watch_way_r : i_wr_way;
`endif

  // ---------------------------------------------------------------------------
  // Last write
  // ---------------------------------------------------------------------------

  // The sweep after reset leaves every way zero
  rw_sfway_t last_r;
  logic      last_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (i_wr_vld && watch_vld && (i_wr_set == watch_set) && (i_wr_way == watch_way)) begin
      last_r <= i_wr_ent;
    end
  end

  assign last_live = (last_r.st != FST_I) || last_r.pin || last_r.pend;

  // ---------------------------------------------------------------------------
  // Lookup in flight
  // ---------------------------------------------------------------------------

  // A result belongs to the lookup accepted one cycle earlier, and sees every
  // write up to and including the cycle of that lookup
  logic    res_vld_r;
  rw_set_t res_set_r;
  rw_tag_t res_tag_r;
  logic    res_watch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_vld_r <= 1'b0;
      res_set_r <= '0;
      res_tag_r <= '0;
    end else begin
      res_vld_r <= i_rd_vld && o_rd_rdy;
      if (i_rd_vld && o_rd_rdy) begin
        res_set_r <= addr_set(i_rd_addr);
        res_tag_r <= addr_tag(i_rd_addr);
      end
    end
  end

  assign res_watch = res_vld_r && watch_vld && (res_set_r == watch_set);

  // ---------------------------------------------------------------------------
  // Engine rules
  // ---------------------------------------------------------------------------

  m_cons_no_wr_in_sweep :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!o_init_busy || !i_wr_vld));

  // ---------------------------------------------------------------------------
  // Read-back
  // ---------------------------------------------------------------------------

  a_cons_hit_ent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!res_watch || !o_hit || (o_hit_way != watch_way) || (o_hit_ent == last_r)));

  a_cons_hit_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!res_watch || !o_hit || (o_hit_way != watch_way) || (last_live && (last_r.tag == res_tag_r))));

  a_cons_hit_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!res_watch || !last_live || (last_r.tag != res_tag_r) || o_hit));

  a_cons_alloc_ent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!res_watch || (o_alloc_way != watch_way) || (o_alloc_ent == last_r)));

  // Tags are only compared for equality, so the proof draws them from four
  // values to keep the solver off the full-width compares
`ifdef FORMAL
  // A written entry is read back through a hit
  c_cons_hit_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (res_watch && o_hit && (o_hit_way == watch_way) && (last_r != '0)));

  m_cons_small_tags :
  assume property (@(posedge i_clk) ((addr_tag(
      i_rd_addr
  ) >> 2) == '0) && ((i_wr_ent.tag >> 2) == '0));

  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
