// =============================================================================
// ICGx1_ASAP7_75t_R.sv
// Simulation model of the integrated clock-gate cell
// =============================================================================

// Elaboration and synthesis take the cell from the PDK library, so the model
// is marked as a black box
(* blackbox *)
module ICGx1_ASAP7_75t_R (
  input  logic CLK,
  input  logic ENA,
  input  logic SE,
  output logic GCLK
);

  logic enable_l;

  // Enable latch, open while the clock is low
  always_latch begin
    if (!CLK) begin
      enable_l = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_l;

endmodule
