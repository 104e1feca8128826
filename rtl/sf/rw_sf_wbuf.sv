// =============================================================================
// rw_sf_wbuf.sv
// Filter write buffer with drain and read forwarding
// =============================================================================

module rw_sf_wbuf
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
    parameter  int BANKS  = 2,
    parameter  int DEPTH  = 8,
    localparam int BANK_W = $clog2(BANKS),
    localparam int ROW_W  = SF_SET_W - BANK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Way write, never refused
    input logic      i_wr_vld,
    input rw_set_t   i_wr_set,
    input rw_way_t   i_wr_way,
    input rw_sfway_t i_wr_ent,

    // Set read in this cycle, which owns its bank, and its buffered ways in
    // the result cycle (zero where not forwarded)
    input  logic                    i_rd_vld,
    input  rw_set_t                 i_rd_set,
    output logic      [SF_WAYS-1:0] o_fwd_vld,
    output rw_sfway_t [SF_WAYS-1:0] o_res_ent,

    // Drain, one way write in every bank without a read
    input  logic                             i_hold,
    output logic      [BANKS-1:0]            o_drain_vld,
    output rw_way_t   [BANKS-1:0]            o_drain_way,
    output logic      [BANKS-1:0][ROW_W-1:0] o_drain_row,
    output rw_sfway_t [BANKS-1:0]            o_drain_ent,

    // One entry short of full, so the next write always fits
    output logic o_full
);

  // Bank of a set, as chosen by rw_sf
  function automatic logic [BANK_W-1:0] set_bank(rw_set_t set);
    set_bank = ^set;
  endfunction

  localparam int CNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  logic      [DEPTH-1:0] vld_r;
  logic      [DEPTH-1:0] vld_nxt;
  rw_set_t   [DEPTH-1:0] set_r;
  rw_way_t   [DEPTH-1:0] way_r;
  rw_sfway_t [DEPTH-1:0] ent_r;

  logic      [DEPTH-1:0] wr_hit;
  logic      [DEPTH-1:0] wr_alloc;
  logic      [DEPTH-1:0] drained;
  logic      [DEPTH-1:0] free_first;
  logic      [CNT_W-1:0] count;

  // Merge into a pending write of the same way, so that a way has at most one
  // entry and drain order between entries never matters
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      wr_hit[e] = i_wr_vld && vld_r[e] && (set_r[e] == i_wr_set) && (way_r[e] == i_wr_way);
    end
  end

  // Lowest free entry
  assign free_first = ~vld_r & (vld_r + 1'b1);
  assign wr_alloc   = (i_wr_vld && (wr_hit == '0)) ? free_first : '0;

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------

  // Every bank picks its entry from flops. A read of this cycle in the bank
  // only cancels the pick, so the late read address stays off the drain
  // data and address.
  always_comb begin
    logic [DEPTH-1:0] cand;
    logic [DEPTH-1:0] pick;
    logic             blocked;
    drained     = '0;
    o_drain_vld = '0;
    o_drain_way = '0;
    o_drain_row = '0;
    o_drain_ent = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < DEPTH; e++) begin
        cand[e] = vld_r[e] && (set_bank(set_r[e]) == BANK_W'(b));
      end
      pick    = cand & (~cand + 1'b1);
      blocked = i_hold || (i_rd_vld && (set_bank(i_rd_set) == BANK_W'(b)));
      for (int e = 0; e < DEPTH; e++) begin
        if (pick[e]) begin
          o_drain_way[b] = way_r[e];
          o_drain_row[b] = set_r[e][SF_SET_W-1:BANK_W];
          o_drain_ent[b] = ent_r[e];
        end
      end
      o_drain_vld[b] = (cand != '0) && !blocked;
      drained        = drained | (blocked ? '0 : pick);
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding to the lookup
  // ---------------------------------------------------------------------------

  // Each way of the read set flops which entry holds it, and the result cycle
  // reads the way from that entry. A write of the read cycle lands in its
  // entry at the same edge, so it is forwarded and stays the younger. None of
  // the entries drains or is reused before the result, because the read
  // blocks the drain of its bank. The selects are kept per way, like the RAM
  // selects of rw_sf, so that no decode sits ahead of the way compare.
  logic [  DEPTH-1:0]            set_hit;
  logic                          wr_same;
  logic [SF_WAYS-1:0][DEPTH-1:0] way_hit;
  logic [SF_WAYS-1:0][DEPTH-1:0] res_sel_nxt;
  logic [SF_WAYS-1:0][DEPTH-1:0] res_sel_r;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      set_hit[e] = vld_r[e] && (set_r[e] == i_rd_set);
    end
  end

  assign wr_same = i_wr_vld && (i_wr_set == i_rd_set);

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      logic wr_here;
      for (int e = 0; e < DEPTH; e++) begin
        way_hit[w][e] = set_hit[e] && (way_r[e] == rw_way_t'(w));
      end
      wr_here        = wr_same && (i_wr_way == rw_way_t'(w));
      o_fwd_vld[w]   = (way_hit[w] != '0) || wr_here;
      res_sel_nxt[w] = way_hit[w] | (wr_here ? wr_alloc : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    res_sel_r <= res_sel_nxt;
  end

  // At most one entry per way is selected, so the entries are combined by
  // AND-OR rather than a priority chain
  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      o_res_ent[w] = '0;
      for (int e = 0; e < DEPTH; e++) begin
        o_res_ent[w] |= res_sel_r[w][e] ? ent_r[e] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  assign vld_nxt = (vld_r & ~drained) | wr_hit | wr_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_hit[e] || wr_alloc[e]) begin
        set_r[e] <= i_wr_set;
        way_r[e] <= i_wr_way;
        ent_r[e] <= i_wr_ent;
      end
    end
  end

  always_comb begin
    count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      count = count + CNT_W'(vld_r[e]);
    end
  end

  assign o_full = (count >= CNT_W'(DEPTH - 1));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A write always finds its entry
  a_wr_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_wr_vld || (wr_hit != '0) || (free_first != '0)))
  else $error("rw_sf_wbuf: write with no free entry");

  // One entry short of full at the start of every cycle
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count <= CNT_W'(DEPTH - 1)))
  else $error("rw_sf_wbuf: %0d entries", count);

  // A read is only accepted while there is room for its bank to stall
  a_rd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_rd_vld || !o_full))
  else $error("rw_sf_wbuf: read accepted while full");

  // Merged writes leave one entry per way
  a_wr_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((wr_hit & (wr_hit - 1'b1)) == '0))
  else $error("rw_sf_wbuf: two entries for one way");

  // The AND-OR forwarding needs at most one entry per way of the read set,
  // and the entries it selects must still be held in the result cycle
  for (genvar w = 0; w < SF_WAYS; w++) begin : g_fwd_chk
    a_fwd_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_rd_vld || ((res_sel_nxt[w] & (res_sel_nxt[w] - 1'b1)) == '0)))
    else $error("rw_sf_wbuf: two entries for way %0d of the read set", w);

    a_res_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!$past(i_rd_vld) || ((res_sel_r[w] & ~vld_r) == '0)))
    else $error("rw_sf_wbuf: entry of way %0d left before its result", w);
  end

  // Nothing drains while the sweep owns the banks
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_hold || (o_drain_vld == '0)))
  else $error("rw_sf_wbuf: drain during hold");

endmodule
