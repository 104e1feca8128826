// =============================================================================
// rw_trk_cons_prop.sv
// Tracker free-once and peer-lost order checks
// =============================================================================

module rw_trk_cons_prop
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
  input logic                  i_to_pop,
  input logic                  i_peer_lost,
  input logic                  o_pl_vld,
  input rw_trk_t               o_pl_trk,
  input logic                  i_pl_pop,
  input logic      [      1:0] i_arr_vld,
  input logic      [    N-1:0] o_rsp_arr
);

  localparam int OFS_W = TRK_IDX_W + 1;

  function automatic logic [N-1:0] hot(logic vld, rw_trk_t trk);
    logic [OFS_W-1:0] ofs;
    ofs = {1'b0, trk} - OFS_W'(BASE);
    hot = '0;
    for (int i = 0; i < N; i++) begin
      hot[i] = vld && (ofs == OFS_W'(i));
    end
  endfunction

  // Trackers below the given one
  function automatic logic [N-1:0] below(rw_trk_t trk);
    logic [OFS_W-1:0] ofs;
    ofs   = {1'b0, trk} - OFS_W'(BASE);
    below = '0;
    for (int i = 0; i < N; i++) begin
      below[i] = OFS_W'(i) < ofs;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Owners and frees
  // ---------------------------------------------------------------------------

  logic [N-1:0] held_r;
  logic [N-1:0] taken;
  logic [N-1:0] freed;
  logic [N-1:0] free_port;
  logic [N-1:0] ret_port;
  logic [N-1:0] frel_port;

  always_comb begin
    taken = '0;
    for (int k = 0; k < KINDS; k++) begin
      taken |= hot(i_alloc[k], o_free_id[k]);
    end
  end

  assign free_port = hot(i_free_vld, i_free_trk);
  assign ret_port  = hot(i_ret_vld, i_ret_trk);
  assign frel_port = hot(i_frel_vld, i_frel_trk);
  assign freed     = free_port | ret_port | frel_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~freed) | taken;
    end
  end

  // ---------------------------------------------------------------------------
  // Trackers due at the loss
  // ---------------------------------------------------------------------------

  // Trackers valid and started when the peer is lost are all due at once, so
  // the sweep takes them in ID order. Later allocations and starts may fall
  // in between, and a tracker that returns to idle waits for its restart.
  // A tracker with a received header since the loss may be passed over.
  logic         lost_r;
  logic [N-1:0] started;
  logic [N-1:0] due_r;
  logic [N-1:0] popped;
  logic [N-1:0] waited_r;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      started[i] = o_state[i] != ST_IDLE;
    end
  end

  assign popped = hot(i_pl_pop, o_pl_trk);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r   <= 1'b0;
      due_r    <= '0;
      waited_r <= '0;
    end else begin
      lost_r   <= i_peer_lost;
      waited_r <= waited_r | (o_rsp_arr & {N{i_peer_lost}});
      if (i_peer_lost && !lost_r) begin
        due_r <= held_r & started & ~freed;
      end else begin
        due_r <= due_r & started & ~freed & ~popped;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine rules
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < KINDS; k++) begin : g_alloc_rule
    m_cons_alloc_avail :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_alloc[k] || o_avail[k]));
  end

  m_cons_wr_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ((hot(
      i_wr_vld, i_wr_trk
  ) & ~held_r) == '0));

  m_cons_st_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ((hot(
      i_st_vld, i_st_trk
  ) & ~held_r) == '0));

  // The engine raises a bank's entry read only for a tracker of that bank
  m_cons_rd_mine :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_rd_vld || (hot(
      1'b1, i_rd_trk
  ) != '0)));

  m_cons_to_pop :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_to_pop || o_to_vld));

  m_cons_free_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ((freed & ~held_r) == '0));

  m_cons_pl_pop :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_pl_pop || o_pl_vld));

  // Link headers are discarded once the peer is lost
  m_cons_arr_lost :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_peer_lost || (i_arr_vld == '0)));

  m_cons_lost_sticky :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!lost_r || i_peer_lost));

  // ---------------------------------------------------------------------------
  // Free once
  // ---------------------------------------------------------------------------

  // The engine never frees one tracker on two ports in one cycle, so the
  // bank sees each tracker freed exactly once a tenure
  m_cons_free_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (((free_port & ret_port) | (free_port & frel_port) | (ret_port & frel_port)) == '0));

  // An ID is offered again only after its free has been applied
  for (genvar k = 0; k < KINDS; k++) begin : g_offer
    a_cons_offer_unheld :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_avail[k] || ((hot(
        1'b1, o_free_id[k]
    ) & (held_r | o_vld)) == '0)));
  end

  // ---------------------------------------------------------------------------
  // Peer-lost order
  // ---------------------------------------------------------------------------

  a_cons_pl_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!i_pl_pop || ((below(
      o_pl_trk
  ) & due_r & held_r & ~waited_r) == '0)));

`ifdef FORMAL
  // The sweep takes a due tracker while a higher one is still due
  c_cons_pl_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pl_pop && ((popped & due_r) != '0) && ((due_r & ~popped) != '0)));

  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
