// =============================================================================
// rw_port_credit_prop.sv
// Credit conservation and return bound
// =============================================================================

module rw_port_credit_prop #(
  parameter int DEPTH  = 16,
  parameter int FREE_W = 1
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [FREE_W-1:0] i_free,
  input logic              o_crd
);

  localparam int BAL_W = $clog2(DEPTH + 1) + 1;
  localparam int RETURN_BOUND = DEPTH + 1;
  localparam int QUIET_W = $clog2(RETURN_BOUND + 1);

  // ---------------------------------------------------------------------------
  // Credits at the sender
  // ---------------------------------------------------------------------------

  // Credits the sender holds plus entries it has pushed and not yet seen
  // freed. A credit is spent by a push, which leaves the balance unchanged.
  logic [  BAL_W-1:0] balance_r;
  logic [QUIET_W-1:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      balance_r <= '0;
      quiet_r   <= '0;
    end else begin
      balance_r <= balance_r + BAL_W'(o_crd) - BAL_W'(i_free);
      if (i_free != '0) begin
        quiet_r <= '0;
      end else if (int'(quiet_r) < RETURN_BOUND) begin
        quiet_r <= quiet_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receiver rules
  // ---------------------------------------------------------------------------

  m_free_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (BAL_W'(i_free) <= balance_r));

  // ---------------------------------------------------------------------------
  // Conservation and return
  // ---------------------------------------------------------------------------

  a_balance_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(balance_r) <= DEPTH));

  // Once frees stop, every credit is back at the sender within RETURN_BOUND
  a_all_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((int'(quiet_r) < RETURN_BOUND) || (int'(balance_r) == DEPTH)));

  // No credit leaves while reset is asserted, the first cycle included
  a_quiet_in_reset :
  assert property (@(posedge i_clk) (i_rst_n || !o_crd));

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule
