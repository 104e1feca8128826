// =============================================================================
// rw_fv_reset.sv
// Reset held over the first proof cycles
// =============================================================================

module rw_fv_reset #(
  parameter int CYCLES = 2
) (
  input logic i_clk,
  input logic i_rst_n
);

  // Reset for the first two cycles and never again, so that a $past term in
  // the design never reads the arbitrary state before the first edge
  logic [CYCLES-1:0] held_r = '1;

  always_ff @(posedge i_clk) begin
    held_r <= held_r >> 1;
  end

  m_reset :
  assume property (@(posedge i_clk) (i_rst_n == !held_r[0]));

endmodule
