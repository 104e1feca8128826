// =============================================================================
// rw_cg.sv
// Clock gate on the ASAP7 integrated gate cell
// =============================================================================

module rw_cg (
  input  logic i_clk,
  input  logic i_en,
  output logic o_clk
);

  // The scan enable is tied low, as the design has no scan chain
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (i_clk),
    .ENA (i_en),
    .SE  (1'b0),
    .GCLK(o_clk)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_en_known :
  assert property (@(posedge i_clk) !$isunknown(i_en));
`endif

endmodule
