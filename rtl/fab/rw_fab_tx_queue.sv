// =============================================================================
// rw_fab_tx_queue.sv
// Fabric transmit queue sending from its head register
// =============================================================================

module rw_fab_tx_queue
  import rw_cfg_pkg::*;
#(
  parameter int WIDTH = 64,
  parameter int CRD_W = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Engine output queue
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_afull,

  // Fabric port
  output logic             o_vld,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_crd
);

  localparam int CNT_W = $clog2(OUT_Q + 1);

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  // The head register drives the port, so a message pushed into an empty
  // queue is on the port in the next cycle
  logic             q_vld;
  logic [CNT_W-1:0] q_count;
  logic [CNT_W-1:0] q_count_nxt;
  logic             send;
  logic             afull_r;

  rw_head_fifo #(
    .DEPTH(OUT_Q),
    .WIDTH(WIDTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (send),
    .o_vld  (q_vld),
    .o_data (o_data),
    .o_count(q_count)
  );

  assign q_count_nxt = q_count + CNT_W'(i_push) - CNT_W'(send);
  assign o_afull     = afull_r;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  logic [CRD_W-1:0] crd_r;
  logic [CRD_W-1:0] crd_nxt;

  assign send    = q_vld && (crd_r != '0);
  assign crd_nxt = crd_r + CRD_W'(i_crd) - CRD_W'(send);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_r   <= '0;
      afull_r <= 1'b0;
    end else begin
      crd_r   <= crd_nxt;
      afull_r <= (OUT_Q - int'(q_count_nxt)) < OUT_Q_AFULL;
    end
  end

  // Gated by reset, so that nothing is sent in the first reset cycle
  assign o_vld = send && i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(q_count) < OUT_Q));

  a_crd_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crd |-> (crd_r != '1) || send);
`endif

endmodule
