// =============================================================================
// rw_fifo_prop.sv
// FIFO order, loss and duplication checks
// =============================================================================

module rw_fifo_prop #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 64
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic                       i_push,
  input logic [          WIDTH-1:0] i_data,
  input logic                       i_pop,
  input logic                       o_vld,
  input logic [          WIDTH-1:0] o_data,
  input logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------

  // Entry 0 is the oldest. A pop shifts every entry down, so the model shares
  // no pointer with the design.
  logic [DEPTH-1:0][WIDTH-1:0] model_q_r;
  logic [CNT_W-1:0]            model_count_r;
  logic [CNT_W-1:0]            model_tail;

  assign model_tail = model_count_r - CNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_push && (CNT_W'(i) == model_tail)) begin
        model_q_r[i] <= i_data;
      end else if (i_pop && (i < DEPTH - 1)) begin
        model_q_r[i] <= model_q_r[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sender rules
  // ---------------------------------------------------------------------------

  m_push_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_push || i_pop || (int'(model_count_r) < DEPTH)));

  m_pop_vld :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!i_pop || (model_count_r != '0)));

  // ---------------------------------------------------------------------------
  // Order, loss and duplication
  // ---------------------------------------------------------------------------

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_count == model_count_r));

  a_vld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_vld == (model_count_r != '0)));

  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_vld || (o_data == model_q_r[0])));

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
