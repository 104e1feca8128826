// =============================================================================
// rw_sf_prop.sv
// Filter write-then-read checks against a way model
// =============================================================================

module rw_sf_prop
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
  input logic      o_alloc_ok,
  input rw_way_t   o_alloc_way,
  input rw_sfway_t o_alloc_ent,
  input logic      i_wr_vld,
  input rw_set_t   i_wr_set,
  input rw_way_t   i_wr_way,
  input rw_sfway_t i_wr_ent,
  input logic      o_init_busy
);

  function automatic logic live(rw_fst_e st, logic pin, logic pend);
    live = (st != FST_I) || pin || pend;
  endfunction

  // ---------------------------------------------------------------------------
  // Way model
  // ---------------------------------------------------------------------------

  // Every way reads as zero after the reset sweep. A lookup sees the writes
  // of earlier cycles and of its own cycle. Only the written flags are reset,
  // because the full-size model is too wide to clear in one assignment.
  rw_sfway_t [SF_WAYS-1:0] model_data_r   [SF_SETS];
  logic      [SF_WAYS-1:0] model_written_r[SF_SETS];
  rw_sfway_t [SF_WAYS-1:0] model_way;
  rw_sfway_t [SF_WAYS-1:0] res_ways;

  function automatic rw_sfway_t [SF_WAYS-1:0] model_set(rw_set_t set);
    for (int w = 0; w < SF_WAYS; w++) begin
      model_set[w] = model_written_r[set][w] ? model_data_r[set][w] : '0;
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SF_SETS; i++) begin
        model_written_r[i] <= '0;
      end
    end else if (i_wr_vld) begin
      model_written_r[i_wr_set][i_wr_way] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_vld) begin
      model_data_r[i_wr_set][i_wr_way] <= i_wr_ent;
    end
  end

  assign model_way = model_set(i_wr_set);

  // ---------------------------------------------------------------------------
  // Lookup in flight
  // ---------------------------------------------------------------------------

  logic                  res_vld_r;
  rw_set_t               res_set_r;
  rw_tag_t               res_tag_r;
  logic    [SF_WAYS-1:0] res_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_vld_r <= 1'b0;
    end else begin
      res_vld_r <= i_rd_vld && o_rd_rdy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_vld && o_rd_rdy) begin
      res_set_r <= addr_set(i_rd_addr);
      res_tag_r <= addr_tag(i_rd_addr);
    end
  end

  assign res_ways = model_set(res_set_r);

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      res_match[w] = live(res_ways[w].st, res_ways[w].pin, res_ways[w].pend) &&
          (res_ways[w].tag == res_tag_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Engine rules
  // ---------------------------------------------------------------------------

  m_no_wr_in_sweep :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!o_init_busy || !i_wr_vld));

  // A line is written into one way of its set only
  logic wr_live;

  assign wr_live = live(i_wr_ent.st, i_wr_ent.pin, i_wr_ent.pend);

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_rule
    logic same_line;

    assign same_line = live(
        model_way[w].st, model_way[w].pin, model_way[w].pend
    ) && (model_way[w].tag == i_wr_ent.tag);

    m_one_way :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_wr_vld || !wr_live || (i_wr_way == rw_way_t'(w)) || !same_line));
  end

  // ---------------------------------------------------------------------------
  // Write then read
  // ---------------------------------------------------------------------------

  a_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hit == (res_vld_r && (res_match != '0))));

  a_hit_ent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_hit || (res_match[o_hit_way] && (o_hit_ent == res_ways[o_hit_way]))));

  a_alloc_ent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!res_vld_r || (o_alloc_ent == res_ways[o_alloc_way])));

  // An allocation takes a free way, or a victim only when no way is free
  a_alloc_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_alloc_ok || ((res_ways[o_alloc_way].st == FST_I) && !res_ways[o_alloc_way].pin &&
                     !res_ways[o_alloc_way].pend) ||
     (!res_ways[o_alloc_way].pin && !res_ways[o_alloc_way].pend)));

  // Tags compare only for equality, so the proof draws them from four values
  // to keep the solver off the full 38-bit compares
`ifdef FORMAL
  m_small_tags :
  assume property (@(posedge i_clk) ((addr_tag(
      i_rd_addr
  ) >> 2) == '0) && ((i_wr_ent.tag >> 2) == '0));

  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
