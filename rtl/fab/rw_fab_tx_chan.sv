// =============================================================================
// rw_fab_tx_chan.sv
// Fabric transmit channel with credits and merge input
// =============================================================================

module rw_fab_tx_chan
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

  // Second source without a queue, served round-robin with the queue
  input  logic             i_alt_vld,
  input  logic [WIDTH-1:0] i_alt_data,
  output logic             o_alt_rdy,

  // Fabric port
  output logic             o_vld,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_crd
);

  localparam int CNT_W = $clog2(OUT_Q + 1);

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------

  logic             q_vld;
  logic [WIDTH-1:0] q_head;
  logic [CNT_W-1:0] q_count;
  logic             q_push;
  logic             q_pop;

  rw_port_fifo #(
    .DEPTH(OUT_Q),
    .WIDTH(WIDTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (q_push),
    .i_data (i_data),
    .i_pop  (q_pop),
    .o_vld  (q_vld),
    .o_data (q_head),
    .o_count(q_count)
  );

  // The flag is registered from the next count, so select reads a flop
  logic             afull_r;
  logic [CNT_W-1:0] q_count_nxt;

  assign q_count_nxt = q_count + CNT_W'(q_push) - CNT_W'(q_pop);
  assign o_afull     = afull_r;

  // ---------------------------------------------------------------------------
  // Source select
  // ---------------------------------------------------------------------------

  // An empty queue hands a pushed message straight to the output register.
  // The second source is ready from registered state only, because its
  // sender raises valid only when it sees ready.
  logic             crd_ok;
  logic             main_vld;
  logic [WIDTH-1:0] main_data;
  logic             alt_turn;
  logic             pick_alt;
  logic             load;
  logic             alt_last_r;

  assign main_vld  = q_vld || i_push;
  assign main_data = q_vld ? q_head : i_data;
  assign alt_turn  = !q_vld || !alt_last_r;
  assign o_alt_rdy = crd_ok && alt_turn;
  assign pick_alt  = i_alt_vld && alt_turn;
  assign load      = crd_ok && (main_vld || pick_alt);
  assign q_pop     = load && !pick_alt && q_vld;
  assign q_push    = i_push && !(load && !pick_alt && !q_vld);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  logic [CRD_W-1:0] crd_r;
  logic [CRD_W-1:0] crd_nxt;

  assign crd_ok = (crd_r != '0);

  always_comb begin
    crd_nxt = crd_r;
    case ({
      i_crd, load
    })
      2'b10:   crd_nxt = crd_r + 1'b1;
      2'b01:   crd_nxt = crd_r - 1'b1;
      default: crd_nxt = crd_r;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic             out_vld_r;
  logic [WIDTH-1:0] out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_r      <= '0;
      out_vld_r  <= 1'b0;
      alt_last_r <= 1'b0;
      afull_r    <= 1'b0;
    end else begin
      crd_r     <= crd_nxt;
      out_vld_r <= load;
      afull_r   <= (OUT_Q - int'(q_count_nxt)) < OUT_Q_AFULL;
      if (load && q_vld && i_alt_vld) begin
        alt_last_r <= pick_alt;
      end
    end
  end

  // Loaded every cycle, because only a valid message is looked at
  always_ff @(posedge i_clk) begin
    out_data_r <= pick_alt ? i_alt_data : main_data;
  end

  // Gated by reset, so that nothing is sent in the first reset cycle
  assign o_vld  = out_vld_r && i_rst_n;
  assign o_data = out_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(q_count) < OUT_Q));

  a_crd_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crd |-> (crd_r != '1) || load);

  a_send_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> crd_ok);

  a_alt_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alt_vld && o_alt_rdy |-> load && pick_alt);
`endif

endmodule
