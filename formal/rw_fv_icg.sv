// =============================================================================
// rw_fv_icg.sv
// Clock-gate cell model for the proofs
// =============================================================================

// The simulation model is a black box to the proof front end, so the proofs
// that reach rw_cg read this copy, which has a body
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
