// =============================================================================
// rw_trk_bank_prop.sv
// Tracker ownership, offer and peer-lost sweep checks
// =============================================================================

module rw_trk_bank_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter  int BASE  = 0,
  parameter  int CNT0  = 128,
  parameter  int CNT1  = 0,
  parameter  int CNT2  = 0,
  localparam int N     = CNT0 + CNT1 + CNT2,
  localparam int KINDS = (CNT2 > 0) ? 3 : (CNT1 > 0) ? 2 : 1
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic      [    N-1:0] o_vld,
  input rw_state_t [    N-1:0] o_state,
  input logic      [KINDS-1:0] o_avail,
  input rw_trk_t   [KINDS-1:0] o_free_id,
  input logic      [KINDS-1:0] i_alloc,
  input logic                  i_rd_vld,
  input rw_trk_t               i_rd_trk,
  input logic                  i_wr_vld,
  input rw_trk_t               i_wr_trk,
  input logic                  i_st_vld,
  input rw_trk_t               i_st_trk,
  input logic                  i_free_vld,
  input rw_trk_t               i_free_trk,
  input logic                  i_ret_vld,
  input rw_trk_t               i_ret_trk,
  input logic                  i_frel_vld,
  input rw_trk_t               i_frel_trk,
  input logic                  o_to_vld,
  input rw_trk_t               o_to_trk,
  input logic                  i_to_pop,
  input logic                  i_peer_lost,
  input logic                  o_pl_vld,
  input rw_trk_t               o_pl_trk,
  input logic                  i_pl_pop,
  input logic      [      1:0] i_arr_vld,
  input rw_trk_t   [      1:0] i_arr_trk,
  input logic                  i_arr_clr_vld,
  input rw_trk_t               i_arr_clr_trk,
  input logic      [    N-1:0] o_rsp_arr,
  input rw_frel_e  [    N-1:0] o_frel
);

  localparam int OFS_W = TRK_IDX_W + 1;

  function automatic int kind_first(int kind);
    kind_first = (kind > 0 ? CNT0 : 0) + (kind > 1 ? CNT1 : 0);
  endfunction

  function automatic int kind_cnt(int kind);
    kind_cnt = (kind == 0) ? CNT0 : (kind == 1) ? CNT1 : CNT2;
  endfunction

  function automatic logic [N-1:0] hot(logic vld, rw_trk_t trk);
    logic [OFS_W-1:0] ofs;
    ofs = {1'b0, trk} - OFS_W'(BASE);
    hot = '0;
    for (int i = 0; i < N; i++) begin
      hot[i] = vld && (ofs == OFS_W'(i));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker owners
  // ---------------------------------------------------------------------------

  logic [N-1:0] held_r;
  logic [N-1:0] taken;
  logic [N-1:0] freed;

  always_comb begin
    taken = '0;
    for (int k = 0; k < KINDS; k++) begin
      taken |= hot(i_alloc[k], o_free_id[k]);
    end
  end

  assign freed = hot(
      i_free_vld, i_free_trk
  ) | hot(
      i_ret_vld, i_ret_trk
  ) | hot(
      i_frel_vld, i_frel_trk
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~freed) | taken;
    end
  end

  // ---------------------------------------------------------------------------
  // Peer-lost sweep
  // ---------------------------------------------------------------------------

  // Every tracker held when the peer is lost, or allocated later, is owed
  // one offer unless it is freed first. An owed tracker in the idle state is
  // due only once it has started.
  logic         lost_r;
  logic [N-1:0] owed_r;
  logic [N-1:0] started;
  logic [N-1:0] popped;
  logic [  1:0] pl_wait_r;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      started[i] = o_state[i] != ST_IDLE;
    end
  end

  assign popped = hot(i_pl_pop, o_pl_trk);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r    <= 1'b0;
      owed_r    <= '0;
      pl_wait_r <= '0;
    end else begin
      lost_r <= i_peer_lost;
      if (i_peer_lost && !lost_r) begin
        owed_r <= (held_r & ~freed) | taken;
      end else begin
        owed_r <= (owed_r & ~freed & ~popped) | (i_peer_lost ? taken : '0);
      end
      if (!o_pl_vld && ((owed_r & started & ~freed & ~o_rsp_arr) != '0)) begin
        pl_wait_r <= pl_wait_r + 1'b1;
      end else begin
        pl_wait_r <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine rules
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < KINDS; k++) begin : g_alloc_rule
    m_alloc_avail :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_alloc[k] || o_avail[k]));
  end

  // Commit writes, state writes and frees name held trackers, and no tracker
  // is freed by two ports at once
  m_wr_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ((hot(
      i_wr_vld, i_wr_trk
  ) & ~held_r) == '0));

  m_st_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ((hot(
      i_st_vld, i_st_trk
  ) & ~held_r) == '0));

  m_free_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ((freed & ~held_r) == '0));

  m_free_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (((hot(
      i_free_vld, i_free_trk
  ) & hot(
      i_ret_vld, i_ret_trk
  )) == '0) && ((hot(
      i_free_vld, i_free_trk
  ) & hot(
      i_frel_vld, i_frel_trk
  )) == '0) && ((hot(
      i_ret_vld, i_ret_trk
  ) & hot(
      i_frel_vld, i_frel_trk
  )) == '0)));

  // The engine raises a bank's entry read only for a tracker of that bank
  m_rd_mine :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_rd_vld || (hot(
      1'b1, i_rd_trk
  ) != '0)));

  m_to_pop :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_to_pop || o_to_vld));

  m_pl_pop :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_pl_pop || o_pl_vld));

  // Peer loss is sticky until reset
  m_lost_sticky :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!lost_r || i_peer_lost));

  // Link headers are discarded once the peer is lost
  m_arr_lost :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_peer_lost || (i_arr_vld == '0)));

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------

  a_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_vld == held_r));

  // The flag of an entry is set by a header that names it and cleared when
  // the engine takes a header for it, whatever the entry's state, valid bit
  // or row. An arrival in the cycle of a clear wins.
  logic [N-1:0] arr_r;
  logic [N-1:0] arr_in;
  logic [N-1:0] arr_out;

  assign arr_in  = hot(i_arr_vld[0], i_arr_trk[0]) | hot(i_arr_vld[1], i_arr_trk[1]);
  assign arr_out = hot(i_arr_clr_vld, i_arr_clr_trk);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_r <= '0;
    end else begin
      arr_r <= (arr_r & ~arr_out) | arr_in;
    end
  end

  logic [N-1:0] held_blk;

  assign held_blk = held_r | arr_r;

  // The offer of each kind is a free tracker of that kind, and there is one
  // whenever a tracker of the kind is free and its response-arrived flag is
  // clear
  for (genvar k = 0; k < KINDS; k++) begin : g_offer
    a_offer_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_avail[k] || ((hot(
        1'b1, o_free_id[k]
    ) & ~held_r) != '0)));

    a_offer_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_avail[k] || ((int'(o_free_id[k]) >= BASE + kind_first(
        k
    )) && (int'(o_free_id[k]) < BASE + kind_first(
        k
    ) + kind_cnt(
        k
    )))));

    a_offer_any :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_avail[k] == (held_blk[kind_first(
        k
    )+:kind_cnt(
        k
    )] != '1)));
  end

  a_to_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_to_vld || ((hot(
      1'b1, o_to_trk
  ) & held_r) != '0)));

  // A tracker whose timeout was taken raises no other until its age
  // restarts. A take of an offer whose tracker restarted while it was
  // offered spends nothing, because the engine drops it as stale.
  logic [N-1:0] to_spent_r;
  logic [N-1:0] restarted;
  logic [N-1:0] offered;
  logic [N-1:0] moved_r;
  logic [N-1:0] spend;

  assign restarted = hot(i_st_vld, i_st_trk) | taken | freed;
  assign offered   = hot(o_to_vld, o_to_trk);
  assign spend     = hot(i_to_pop, o_to_trk) & ~moved_r & ~restarted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_spent_r <= '0;
      moved_r    <= '0;
    end else begin
      to_spent_r <= (to_spent_r | spend) & ~restarted;
      moved_r    <= (moved_r | restarted) & offered & ~hot(i_to_pop, o_to_trk);
    end
  end

  a_to_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((offered & to_spent_r) == '0));

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------

  a_pl_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_pl_vld || ((hot(
      1'b1, o_pl_trk
  ) & owed_r & held_r) != '0)));

  // A started tracker that is owed, with no received header waiting, is
  // offered within one cycle
  a_pl_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pl_wait_r <= 2'd1));

  // ---------------------------------------------------------------------------
  // Response-arrived flag
  // ---------------------------------------------------------------------------

  a_arr_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rsp_arr == arr_r));

  // A free entry reads idle and unarmed, so a header that names it is keyed
  // in state 0
  logic [N-1:0] free_busy;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      free_busy[i] = !held_r[i] && ((o_state[i] != ST_IDLE) || (o_frel[i] != FREL_NONE));
    end
  end

  a_free_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_busy == '0));

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
