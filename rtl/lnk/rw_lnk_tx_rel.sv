// =============================================================================
// rw_lnk_tx_rel.sv
// Release queues of the response and data VCs
// =============================================================================

module rw_lnk_tx_rel
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter int RSP_Q = 2,
  parameter int DAT_Q = 6
) (
  input logic i_clk,
  input logic i_rst_n,

  // Releases of messages taken from the arbiter, response then data
  input  logic    [1:0] i_wr,
  input  rw_rel_t [1:0] i_wr_rel,
  output logic    [1:0] o_room,

  // Header with a release taken by the link, per queue
  input logic [1:0] i_sent,

  // Engine side
  output logic    o_rel_vld,
  output rw_rel_t o_rel,
  input  logic    i_rel_pop
);

  localparam int N_LANE = 2;
  localparam int LANE_Q[N_LANE] = '{RSP_Q, DAT_Q};
  localparam int REL_W = $bits(rw_rel_t);

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // Headers leave in the order their messages were taken, so the entries
  // whose headers have not been taken yet are always the newest ones
  logic    [N_LANE-1:0] lane_vis;
  logic    [N_LANE-1:0] lane_pop;
  rw_rel_t [N_LANE-1:0] lane_head;

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_lane
    localparam int CNT_W = $clog2(LANE_Q[lane] + 1);

    logic [CNT_W-1:0] count;
    logic [CNT_W-1:0] pend_r;
    logic             fifo_vld;

    rw_port_fifo #(
      .DEPTH(LANE_Q[lane]),
      .WIDTH(REL_W)
    ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_wr[lane]),
      .i_data (i_wr_rel[lane]),
      .i_pop  (lane_pop[lane]),
      .o_vld  (fifo_vld),
      .o_data (lane_head[lane]),
      .o_count(count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_r <= '0;
      end else begin
        pend_r <= pend_r + CNT_W'(i_wr[lane]) - CNT_W'(i_sent[lane]);
      end
    end

    assign lane_vis[lane] = fifo_vld && (count != pend_r);
    assign o_room[lane]   = (int'(count) < LANE_Q[lane]);

`ifndef SYNTHESIS
    a_pend_le_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r <= count);

    a_sent_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent[lane] |-> (pend_r != '0));

    a_write_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr[lane] |-> o_room[lane]);
`endif
  end

  // ---------------------------------------------------------------------------
  // Engine side
  // ---------------------------------------------------------------------------

  // The lanes take turns when both hold a visible entry
  logic turn_r;
  logic pick;

  assign pick      = (lane_vis == 2'b11) ? turn_r : lane_vis[1];
  assign o_rel_vld = (lane_vis != '0);
  assign o_rel     = lane_head[pick];
  assign lane_pop  = i_rel_pop ? (pick ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else if (i_rel_pop && (lane_vis == 2'b11)) begin
      turn_r <= !turn_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pop_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_pop |-> o_rel_vld);
`endif

endmodule
