// =============================================================================
// rw_port_credit.sv
// Receive credit return, one pulse per cycle
// =============================================================================

module rw_port_credit #(
  parameter int DEPTH  = 16,
  parameter int FREE_W = 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic [FREE_W-1:0] i_free,
  output logic              o_crd
);

  localparam int CNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Credits owed to the sender
  // ---------------------------------------------------------------------------

  // The count starts at the queue depth, so the initial credits leave one a
  // cycle from the first cycle after reset, and a freed entry is returned in
  // the next cycle when nothing else is owed.
  logic [CNT_W-1:0] owed_r;
  logic [CNT_W-1:0] owed_nxt;
  logic             give;
  logic             crd_r;

  assign give     = (owed_r != '0) || (i_free != '0);
  assign owed_nxt = owed_r + CNT_W'(i_free) - CNT_W'(give);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= CNT_W'(DEPTH);
      crd_r  <= 1'b0;
    end else begin
      owed_r <= owed_nxt;
      crd_r  <= give;
    end
  end

  // Gated by reset, so that no credit leaves in the first reset cycle
  assign o_crd = crd_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_owed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owed_r) <= DEPTH);

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_crd);
`endif

endmodule
